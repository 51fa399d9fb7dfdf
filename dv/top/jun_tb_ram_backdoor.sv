// Raw access to the RAM wrappers of the slice under test, by instance path.
module jun_tb_ram_backdoor;
  import jun_pkg::*;
  import jun_tb_pkg::*;

  class rows_of_dut extends tb_ram_rows;
    virtual function int banks(tb_ram_e ram);
      case (ram)
        RAM_SF: return 16;
        RAM_TAG0: return 8;
        RAM_TAG1: return 8;
        RAM_SLC_DATA: return 4;
        RAM_DBUF: return 4;
        default: return 0;
      endcase
    endfunction

    virtual function int rows(tb_ram_e ram);
      case (ram)
        RAM_SF: return int'(tb_jun_hn.dut.u_sf.gen_bank[0].u_ram.DEPTH);
        RAM_TAG0: return int'(tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[0].gen_bank[0].u_ram.DEPTH);
        RAM_TAG1: return int'(tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[1].gen_bank[0].u_ram.DEPTH);
        RAM_SLC_DATA: return int'(tb_jun_hn.dut.u_slc_data.gen_bank[0].u_ram.DEPTH);
        RAM_DBUF: return int'(tb_jun_hn.dut.u_dbuf.gen_bank[0].u_bank.u_ram.DEPTH);
        default: return 0;
      endcase
    endfunction

    virtual function int row_bits(tb_ram_e ram);
      case (ram)
        RAM_SF: return int'(tb_jun_hn.dut.u_sf.gen_bank[0].u_ram.WIDTH);
        RAM_TAG0: return int'(tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[0].gen_bank[0].u_ram.WIDTH);
        RAM_TAG1: return int'(tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[1].gen_bank[0].u_ram.WIDTH);
        RAM_SLC_DATA: return int'(tb_jun_hn.dut.u_slc_data.gen_bank[0].u_ram.WIDTH);
        RAM_DBUF: return int'(tb_jun_hn.dut.u_dbuf.gen_bank[0].u_bank.u_ram.WIDTH);
        default: return 0;
      endcase
    endfunction

    virtual function tb_ram_row_t peek(tb_ram_e ram, int bank, int row);
      case (ram)
        RAM_SF:
        case (bank)
          0: return tb_ram_row_t'(tb_jun_hn.dut.u_sf.gen_bank[0].u_ram.backdoor_read(row));
          1: return tb_ram_row_t'(tb_jun_hn.dut.u_sf.gen_bank[1].u_ram.backdoor_read(row));
          2: return tb_ram_row_t'(tb_jun_hn.dut.u_sf.gen_bank[2].u_ram.backdoor_read(row));
          3: return tb_ram_row_t'(tb_jun_hn.dut.u_sf.gen_bank[3].u_ram.backdoor_read(row));
          4: return tb_ram_row_t'(tb_jun_hn.dut.u_sf.gen_bank[4].u_ram.backdoor_read(row));
          5: return tb_ram_row_t'(tb_jun_hn.dut.u_sf.gen_bank[5].u_ram.backdoor_read(row));
          6: return tb_ram_row_t'(tb_jun_hn.dut.u_sf.gen_bank[6].u_ram.backdoor_read(row));
          7: return tb_ram_row_t'(tb_jun_hn.dut.u_sf.gen_bank[7].u_ram.backdoor_read(row));
          8: return tb_ram_row_t'(tb_jun_hn.dut.u_sf.gen_bank[8].u_ram.backdoor_read(row));
          9: return tb_ram_row_t'(tb_jun_hn.dut.u_sf.gen_bank[9].u_ram.backdoor_read(row));
          10: return tb_ram_row_t'(tb_jun_hn.dut.u_sf.gen_bank[10].u_ram.backdoor_read(row));
          11: return tb_ram_row_t'(tb_jun_hn.dut.u_sf.gen_bank[11].u_ram.backdoor_read(row));
          12: return tb_ram_row_t'(tb_jun_hn.dut.u_sf.gen_bank[12].u_ram.backdoor_read(row));
          13: return tb_ram_row_t'(tb_jun_hn.dut.u_sf.gen_bank[13].u_ram.backdoor_read(row));
          14: return tb_ram_row_t'(tb_jun_hn.dut.u_sf.gen_bank[14].u_ram.backdoor_read(row));
          15: return tb_ram_row_t'(tb_jun_hn.dut.u_sf.gen_bank[15].u_ram.backdoor_read(row));
          default: ;
        endcase
        RAM_TAG0:
        case (bank)
          0: return tb_ram_row_t'(tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[0].gen_bank[0].u_ram.backdoor_read(row));
          1: return tb_ram_row_t'(tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[0].gen_bank[1].u_ram.backdoor_read(row));
          2: return tb_ram_row_t'(tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[0].gen_bank[2].u_ram.backdoor_read(row));
          3: return tb_ram_row_t'(tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[0].gen_bank[3].u_ram.backdoor_read(row));
          4: return tb_ram_row_t'(tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[0].gen_bank[4].u_ram.backdoor_read(row));
          5: return tb_ram_row_t'(tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[0].gen_bank[5].u_ram.backdoor_read(row));
          6: return tb_ram_row_t'(tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[0].gen_bank[6].u_ram.backdoor_read(row));
          7: return tb_ram_row_t'(tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[0].gen_bank[7].u_ram.backdoor_read(row));
          default: ;
        endcase
        RAM_TAG1:
        case (bank)
          0: return tb_ram_row_t'(tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[1].gen_bank[0].u_ram.backdoor_read(row));
          1: return tb_ram_row_t'(tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[1].gen_bank[1].u_ram.backdoor_read(row));
          2: return tb_ram_row_t'(tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[1].gen_bank[2].u_ram.backdoor_read(row));
          3: return tb_ram_row_t'(tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[1].gen_bank[3].u_ram.backdoor_read(row));
          4: return tb_ram_row_t'(tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[1].gen_bank[4].u_ram.backdoor_read(row));
          5: return tb_ram_row_t'(tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[1].gen_bank[5].u_ram.backdoor_read(row));
          6: return tb_ram_row_t'(tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[1].gen_bank[6].u_ram.backdoor_read(row));
          7: return tb_ram_row_t'(tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[1].gen_bank[7].u_ram.backdoor_read(row));
          default: ;
        endcase
        RAM_SLC_DATA:
        case (bank)
          0: return tb_ram_row_t'(tb_jun_hn.dut.u_slc_data.gen_bank[0].u_ram.backdoor_read(row));
          1: return tb_ram_row_t'(tb_jun_hn.dut.u_slc_data.gen_bank[1].u_ram.backdoor_read(row));
          2: return tb_ram_row_t'(tb_jun_hn.dut.u_slc_data.gen_bank[2].u_ram.backdoor_read(row));
          3: return tb_ram_row_t'(tb_jun_hn.dut.u_slc_data.gen_bank[3].u_ram.backdoor_read(row));
          default: ;
        endcase
        RAM_DBUF:
        case (bank)
          0: return tb_ram_row_t'(tb_jun_hn.dut.u_dbuf.gen_bank[0].u_bank.u_ram.backdoor_read(row));
          1: return tb_ram_row_t'(tb_jun_hn.dut.u_dbuf.gen_bank[1].u_bank.u_ram.backdoor_read(row));
          2: return tb_ram_row_t'(tb_jun_hn.dut.u_dbuf.gen_bank[2].u_bank.u_ram.backdoor_read(row));
          3: return tb_ram_row_t'(tb_jun_hn.dut.u_dbuf.gen_bank[3].u_bank.u_ram.backdoor_read(row));
          default: ;
        endcase
        default: ;
      endcase
      $fatal(1, "RAM backdoor: no bank %0d in %s", bank, ram.name());
      return '0;
    endfunction

    virtual function void flip(tb_ram_e ram, int bank, int row, int bit_index);
      case (ram)
        RAM_SF:
        case (bank)
          0: tb_jun_hn.dut.u_sf.gen_bank[0].u_ram.backdoor_flip(row, bit_index);
          1: tb_jun_hn.dut.u_sf.gen_bank[1].u_ram.backdoor_flip(row, bit_index);
          2: tb_jun_hn.dut.u_sf.gen_bank[2].u_ram.backdoor_flip(row, bit_index);
          3: tb_jun_hn.dut.u_sf.gen_bank[3].u_ram.backdoor_flip(row, bit_index);
          4: tb_jun_hn.dut.u_sf.gen_bank[4].u_ram.backdoor_flip(row, bit_index);
          5: tb_jun_hn.dut.u_sf.gen_bank[5].u_ram.backdoor_flip(row, bit_index);
          6: tb_jun_hn.dut.u_sf.gen_bank[6].u_ram.backdoor_flip(row, bit_index);
          7: tb_jun_hn.dut.u_sf.gen_bank[7].u_ram.backdoor_flip(row, bit_index);
          8: tb_jun_hn.dut.u_sf.gen_bank[8].u_ram.backdoor_flip(row, bit_index);
          9: tb_jun_hn.dut.u_sf.gen_bank[9].u_ram.backdoor_flip(row, bit_index);
          10: tb_jun_hn.dut.u_sf.gen_bank[10].u_ram.backdoor_flip(row, bit_index);
          11: tb_jun_hn.dut.u_sf.gen_bank[11].u_ram.backdoor_flip(row, bit_index);
          12: tb_jun_hn.dut.u_sf.gen_bank[12].u_ram.backdoor_flip(row, bit_index);
          13: tb_jun_hn.dut.u_sf.gen_bank[13].u_ram.backdoor_flip(row, bit_index);
          14: tb_jun_hn.dut.u_sf.gen_bank[14].u_ram.backdoor_flip(row, bit_index);
          15: tb_jun_hn.dut.u_sf.gen_bank[15].u_ram.backdoor_flip(row, bit_index);
          default: $fatal(1, "RAM backdoor: no bank %0d in %s", bank, ram.name());
        endcase
        RAM_TAG0:
        case (bank)
          0: tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[0].gen_bank[0].u_ram.backdoor_flip(row, bit_index);
          1: tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[0].gen_bank[1].u_ram.backdoor_flip(row, bit_index);
          2: tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[0].gen_bank[2].u_ram.backdoor_flip(row, bit_index);
          3: tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[0].gen_bank[3].u_ram.backdoor_flip(row, bit_index);
          4: tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[0].gen_bank[4].u_ram.backdoor_flip(row, bit_index);
          5: tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[0].gen_bank[5].u_ram.backdoor_flip(row, bit_index);
          6: tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[0].gen_bank[6].u_ram.backdoor_flip(row, bit_index);
          7: tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[0].gen_bank[7].u_ram.backdoor_flip(row, bit_index);
          default: $fatal(1, "RAM backdoor: no bank %0d in %s", bank, ram.name());
        endcase
        RAM_TAG1:
        case (bank)
          0: tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[1].gen_bank[0].u_ram.backdoor_flip(row, bit_index);
          1: tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[1].gen_bank[1].u_ram.backdoor_flip(row, bit_index);
          2: tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[1].gen_bank[2].u_ram.backdoor_flip(row, bit_index);
          3: tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[1].gen_bank[3].u_ram.backdoor_flip(row, bit_index);
          4: tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[1].gen_bank[4].u_ram.backdoor_flip(row, bit_index);
          5: tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[1].gen_bank[5].u_ram.backdoor_flip(row, bit_index);
          6: tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[1].gen_bank[6].u_ram.backdoor_flip(row, bit_index);
          7: tb_jun_hn.dut.u_slc_tag.u_store.gen_copy[1].gen_bank[7].u_ram.backdoor_flip(row, bit_index);
          default: $fatal(1, "RAM backdoor: no bank %0d in %s", bank, ram.name());
        endcase
        RAM_SLC_DATA:
        case (bank)
          0: tb_jun_hn.dut.u_slc_data.gen_bank[0].u_ram.backdoor_flip(row, bit_index);
          1: tb_jun_hn.dut.u_slc_data.gen_bank[1].u_ram.backdoor_flip(row, bit_index);
          2: tb_jun_hn.dut.u_slc_data.gen_bank[2].u_ram.backdoor_flip(row, bit_index);
          3: tb_jun_hn.dut.u_slc_data.gen_bank[3].u_ram.backdoor_flip(row, bit_index);
          default: $fatal(1, "RAM backdoor: no bank %0d in %s", bank, ram.name());
        endcase
        RAM_DBUF:
        case (bank)
          0: tb_jun_hn.dut.u_dbuf.gen_bank[0].u_bank.u_ram.backdoor_flip(row, bit_index);
          1: tb_jun_hn.dut.u_dbuf.gen_bank[1].u_bank.u_ram.backdoor_flip(row, bit_index);
          2: tb_jun_hn.dut.u_dbuf.gen_bank[2].u_bank.u_ram.backdoor_flip(row, bit_index);
          3: tb_jun_hn.dut.u_dbuf.gen_bank[3].u_bank.u_ram.backdoor_flip(row, bit_index);
          default: $fatal(1, "RAM backdoor: no bank %0d in %s", bank, ram.name());
        endcase
        default: ;
      endcase
    endfunction
  endclass

  rows_of_dut rows = new();
endmodule
