// Held SF and SLC ways of the tracker and buffer entries, and the masks for victim choice.
module jun_pocq_held #(
    parameter jun_pkg::jun_cfg_t CFG = jun_pkg::JUN_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Record from a successful pass
    input logic                          record_valid,
    input logic [  jun_pkg::ENTRY_W-1:0] record_entry,
    input logic                          record_sf_valid,
    input logic [ jun_pkg::SF_SET_W-1:0] record_sf_set,
    input logic [ jun_pkg::SF_WAY_W-1:0] record_sf_way,
    input logic                          record_slc_valid,
    input logic [jun_pkg::SLC_SET_W-1:0] record_slc_set,
    input logic [jun_pkg::SLC_WAY_W-1:0] record_slc_way,

    // Release of an entry
    input logic                        release_valid,
    input logic [jun_pkg::ENTRY_W-1:0] release_entry,

    // SLC way of an SF victim-buffer line, held until the buffer entry leaves
    input logic                                      victim_record_valid,
    input logic [$clog2(jun_pkg::SF_VICTIM_MAX)-1:0] victim_record_index,
    input logic [           CFG.sf_victim_depth-1:0] victim_free,

    // SLC way of a twice-failed eviction line, held until its queue entry leaves
    input logic                                  putback_record_valid,
    input logic [$clog2(jun_pkg::EVICT_MAX)-1:0] putback_record_index,
    input logic [           CFG.evict_depth-1:0] putback_free,

    // Pass in P1
    input logic                          lookup_valid,
    input logic [ jun_pkg::SF_SET_W-1:0] lookup_sf_set,
    input logic [jun_pkg::SLC_SET_W-1:0] lookup_slc_set,

    // Masks in P2
    output logic [ CFG.sf_ways-1:0] sf_held_ways,
    output logic [CFG.slc_ways-1:0] slc_held_ways
);

  import jun_pkg::*;

  localparam int unsigned SF_WAYS = CFG.sf_ways;
  localparam int unsigned SLC_WAYS = CFG.slc_ways;
  localparam int unsigned VICTIM_DEPTH = CFG.sf_victim_depth;
  localparam int unsigned VICTIM_W = $clog2(SF_VICTIM_MAX);
  localparam int unsigned EVICT_DEPTH = CFG.evict_depth;
  localparam int unsigned EVICT_W = $clog2(EVICT_MAX);
  localparam int unsigned BUFFERS = VICTIM_DEPTH + EVICT_DEPTH;

  // RECORDS
  logic [TRACKER_MAX-1:0] sf_valid_q;
  logic [TRACKER_MAX-1:0][SF_SET_W-1:0] sf_set_q;
  logic [TRACKER_MAX-1:0][SF_WAY_W-1:0] sf_way_q;
  logic [TRACKER_MAX-1:0] slc_valid_q;
  logic [TRACKER_MAX-1:0][SLC_SET_W-1:0] slc_set_q;
  logic [TRACKER_MAX-1:0][SLC_WAY_W-1:0] slc_way_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_valid_q <= '0;
      sf_set_q <= '0;
      sf_way_q <= '0;
      slc_valid_q <= '0;
      slc_set_q <= '0;
      slc_way_q <= '0;
    end else begin
      for (int e = 0; e < TRACKER_MAX; e++) begin
        if (release_valid && release_entry == ENTRY_W'(e)) begin
          sf_valid_q[e]  <= 1'b0;
          slc_valid_q[e] <= 1'b0;
        end else if (record_valid && record_entry == ENTRY_W'(e)) begin
          if (record_sf_valid) begin
            sf_valid_q[e] <= 1'b1;
            sf_set_q[e]   <= record_sf_set;
            sf_way_q[e]   <= record_sf_way;
          end
          if (record_slc_valid) begin
            slc_valid_q[e] <= 1'b1;
            slc_set_q[e]   <= record_slc_set;
            slc_way_q[e]   <= record_slc_way;
          end
        end
      end
    end
  end

  // BUFFER RECORDS
  // Victim-buffer entries first, then eviction-queue entries
  logic [BUFFERS-1:0] buffer_record;
  logic [BUFFERS-1:0] buffer_free;
  logic [BUFFERS-1:0] buffer_valid_q;
  logic [BUFFERS-1:0][SLC_SET_W-1:0] buffer_set_q;
  logic [BUFFERS-1:0][SLC_WAY_W-1:0] buffer_way_q;

  always_comb begin
    for (int k = 0; k < VICTIM_DEPTH; k++) begin
      buffer_record[k] = victim_record_valid && victim_record_index == VICTIM_W'(k);
    end
    for (int k = 0; k < EVICT_DEPTH; k++) begin
      buffer_record[VICTIM_DEPTH+k] = putback_record_valid && putback_record_index == EVICT_W'(k);
    end
  end

  assign buffer_free = {putback_free, victim_free};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_valid_q <= '0;
      buffer_set_q   <= '0;
      buffer_way_q   <= '0;
    end else begin
      for (int k = 0; k < BUFFERS; k++) begin
        if (buffer_free[k]) begin
          buffer_valid_q[k] <= 1'b0;
        end else if (buffer_record[k]) begin
          buffer_valid_q[k] <= 1'b1;
          buffer_set_q[k]   <= record_slc_set;
          buffer_way_q[k]   <= record_slc_way;
        end
      end
    end
  end

  // P1 COMPARE
  logic [ SF_WAYS-1:0] sf_mask;
  logic [SLC_WAYS-1:0] slc_mask;

  always_comb begin
    sf_mask  = '0;
    slc_mask = '0;
    for (int e = 0; e < TRACKER_MAX; e++) begin
      for (int w = 0; w < SF_WAYS; w++) begin
        if (sf_valid_q[e] && sf_set_q[e] == lookup_sf_set && sf_way_q[e] == SF_WAY_W'(w)) begin
          sf_mask[w] = 1'b1;
        end
      end
      for (int w = 0; w < SLC_WAYS; w++) begin
        if (slc_valid_q[e] && slc_set_q[e] == lookup_slc_set && slc_way_q[e] == SLC_WAY_W'(w)) begin
          slc_mask[w] = 1'b1;
        end
      end
    end
    for (int k = 0; k < BUFFERS; k++) begin
      for (int w = 0; w < SLC_WAYS; w++) begin
        if (buffer_valid_q[k] && buffer_set_q[k] == lookup_slc_set
            && buffer_way_q[k] == SLC_WAY_W'(w)) begin
          slc_mask[w] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_held_ways  <= '0;
      slc_held_ways <= '0;
    end else begin
      sf_held_ways  <= lookup_valid ? sf_mask : '0;
      slc_held_ways <= lookup_valid ? slc_mask : '0;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  a_sf_way_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && record_sf_valid |-> int'(record_sf_way) < SF_WAYS);

  a_slc_way_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && record_slc_valid |-> int'(record_slc_way) < SLC_WAYS);

  a_victim_way_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      victim_record_valid |-> int'(record_slc_way) < SLC_WAYS
                              && int'(victim_record_index) < VICTIM_DEPTH);

  a_putback_way_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      putback_record_valid |-> int'(record_slc_way) < SLC_WAYS
                               && int'(putback_record_index) < EVICT_DEPTH);

  a_buffer_record_once :
  assert property (@(posedge clk) disable iff (!rst_n) (buffer_record & buffer_valid_q) == '0);

  a_one_buffer_record :
  assert property (@(posedge clk) disable iff (!rst_n) !(victim_record_valid && putback_record_valid));

  a_record_entry_exists :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid |-> int'(record_entry) < CFG.tracker_depth);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
