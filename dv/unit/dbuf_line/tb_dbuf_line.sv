// Data buffer testbench with the SLC reader built as a line reader, as in jun_hn.
module tb_dbuf_line;

  tb_dbuf #(.SLC_LINE_READ(1'b1)) u_tb ();

endmodule
