// Wait bound of an eviction queue entry's read and writes, bound into jun_slc_tag_evict.
module jun_tb_evict_wait
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    localparam int unsigned Depth = CFG.evict_depth,
    localparam int unsigned IndexWidth = $clog2(EVICT_MAX)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [      Depth-1:0] push_onehot,
    input logic                   owner_push,
    input logic                   read_valid,
    input logic                   read_ready,
    input logic [DBUF_LINE_W-1:0] read_buffer_line,
    input logic                   read_putback,
    input logic                   read_done_valid,
    input logic [DBUF_LINE_W-1:0] read_done_buffer_line,
    input logic                   write_valid,
    input logic                   write_ready,
    input logic [ IndexWidth-1:0] write_index,
    input logic                   write_done_valid,
    input logic [ IndexWidth-1:0] write_done_index,
    input logic                   write_done_error
);

  // WAITS PER ENTRY
  // The neighbour waits of the formal bound are measured at the unit's ports from the push of an
  // eviction: the longest wait of any read offer before its own read is taken (READ_TAKE), the
  // cycles from that take to the read done (READ), and for each write the longest wait of any
  // write offer before it is taken (WRITE_TAKE) and the cycles from the take to the SN's answer
  // (ANSWER). The last answer, a success or a second failure, may come at most
  // Depth x READ_TAKE + READ + W cycles after the push, with Depth x WRITE_TAKE + 1 + ANSWER
  // in W for each write.
  int unsigned read_run;  // cycles the present offers waited before this one
  int unsigned write_run;
  bit          watched[Depth];  // pushed as an eviction, last answer not yet in
  int unsigned age[Depth];
  bit          read_taken[Depth];
  bit          reading[Depth];
  bit          writing[Depth];
  int unsigned read_take_wait[Depth];
  int unsigned read_time[Depth];
  int unsigned write_take_wait[Depth];
  int unsigned answer_run[Depth];
  int unsigned answer[Depth];
  int unsigned writes[Depth];
  int unsigned bound[Depth];
  logic [Depth-1:0] late;
  int unsigned episodes;
  int unsigned longest;
  int unsigned longest_bound;

  function automatic int unsigned most(input int unsigned a, input int unsigned b);
    return (a > b) ? a : b;
  endfunction

  // The answer's own cycle counts in its wait
  always_comb begin
    for (int k = 0; k < Depth; k++) begin
      bit last;
      last = write_done_valid && int'(write_done_index) == k && writing[k]
          && (!write_done_error || writes[k] >= 2);
      bound[k] = Depth * read_take_wait[k] + read_time[k]
          + writes[k] * (Depth * write_take_wait[k] + 1 + most(answer[k], answer_run[k] + 1));
      late[k] = watched[k] && last && age[k] + 1 > bound[k];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_run  <= 0;
      write_run <= 0;
      foreach (watched[k]) begin
        watched[k] <= 0;
        reading[k] <= 0;
        writing[k] <= 0;
      end
    end else begin
      read_run  <= (read_valid && !read_ready) ? read_run + 1 : 0;
      write_run <= (write_valid && !write_ready) ? write_run + 1 : 0;

      for (int k = 0; k < Depth; k++) begin
        bit read_took;
        bit read_done;
        bit write_took;
        bit answered;
        read_took = read_valid && read_ready && !read_putback
            && int'(read_buffer_line) == DBUF_EVICT_BASE + k;
        read_done = read_done_valid && int'(read_done_buffer_line) == DBUF_EVICT_BASE + k;
        write_took = write_valid && write_ready && int'(write_index) == k;
        answered = write_done_valid && int'(write_done_index) == k;

        if (push_onehot[k]) begin
          watched[k]         <= !owner_push;
          age[k]             <= 0;
          read_taken[k]      <= 0;
          read_take_wait[k]  <= 0;
          read_time[k]       <= 0;
          write_take_wait[k] <= 0;
          answer[k]          <= 0;
          writes[k]          <= 0;
          continue;
        end
        if (!watched[k]) continue;

        age[k] <= age[k] + 1;
        if (!read_taken[k] && read_valid) read_take_wait[k] <= most(read_take_wait[k], read_run + 1);
        if (read_took) read_taken[k] <= 1;

        if (reading[k]) read_time[k] <= read_time[k] + 1;
        if (read_took) reading[k] <= 1;
        if (read_done) reading[k] <= 0;

        // Each write waits for the write offer from the read done or the failed answer
        if (read_taken[k] && !reading[k] && !writing[k] && write_valid) begin
          write_take_wait[k] <= most(write_take_wait[k], write_run + 1);
        end
        if (writing[k]) begin
          answer_run[k] <= answer_run[k] + 1;
          answer[k]     <= most(answer[k], answer_run[k] + 1);
        end
        if (write_took) begin
          writing[k]    <= 1;
          writes[k]     <= writes[k] + 1;
          answer_run[k] <= 0;
        end

        if (answered && writing[k]) begin
          writing[k] <= 0;
          if (!write_done_error || writes[k] >= 2) begin
            episodes++;
            if (age[k] + 1 > longest) begin
              longest = age[k] + 1;
              longest_bound = bound[k];
            end
            watched[k] <= 0;
          end
        end
      end
    end
  end

  // Assertion failures alone do not fail a run in every simulator, so each one
  // is also counted into the test's error total.
  for (genvar k = 0; k < Depth; k++) begin : gen_check
    a_evict_answered :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !late[k])
    else begin
      jun_tb_pkg::bound_check_errors++;
      $error(
          "evict wait: entry %0d answered after %0d cycles, bound %0d (read offers up to %0d, read %0d, write offers up to %0d, answers up to %0d, %0d writes)",
          k, $sampled(age[k]) + 1, $sampled(bound[k]), $sampled(read_take_wait[k]),
          $sampled(read_time[k]), $sampled(write_take_wait[k]), $sampled(answer[k]),
          $sampled(writes[k]));
    end
  end

  final
    $display(
        "evict wait: %0d reads and writes ended, longest %0d cycles against a bound of %0d",
        episodes,
        longest,
        longest_bound
    );

endmodule
