// System cache eviction queue, which writes dirty victims downstream.
module jun_slc_tag_evict
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    localparam int unsigned Depth = CFG.evict_depth,
    localparam int unsigned IndexWidth = $clog2(EVICT_MAX),
    localparam int unsigned ArbIndexWidth = $clog2(CFG.evict_depth),
    localparam int unsigned CountWidth = $clog2(EVICT_MAX + 1)
) (
    input logic clk,
    input logic rst_n,

    // Push of a dirty victim
    input logic                   push_valid,
    input logic [LINE_ADDR_W-1:0] push_line,
    input logic [  SLC_SET_W-1:0] push_set,
    input logic [  SLC_WAY_W-1:0] push_way,

    // Occupancy and hazard view
    output logic [CountWidth-1:0]                  count,
    output logic                                   full,
    output logic                                   nearly_full,   // only the put-back entry free
    output logic [     Depth-1:0]                  entry_valid,
    output logic [     Depth-1:0][LINE_ADDR_W-1:0] entry_line,
    output logic [     Depth-1:0][  SLC_SET_W-1:0] entry_set,
    output logic [     Depth-1:0][  SLC_WAY_W-1:0] entry_way,
    output logic [     Depth-1:0]                  entry_unread,  // way not yet read out
    output logic [     Depth-1:0]                  free,

    // Line compare for the pass in P2
    input  logic                   compare_valid,
    input  logic [LINE_ADDR_W-1:0] compare_line,
    output logic                   match,
    output logic [ IndexWidth-1:0] match_index,

    // Victim line read into the data buffer
    output logic                   read_valid,
    input  logic                   read_ready,
    output logic [  SLC_SET_W-1:0] read_set,
    output logic [  SLC_WAY_W-1:0] read_way,
    output logic [DBUF_LINE_W-1:0] read_buffer_line,
    input  logic                   read_done_valid,
    input  logic [DBUF_LINE_W-1:0] read_done_buffer_line,

    // Downstream write
    output logic                   write_valid,
    input  logic                   write_ready,
    output logic [ IndexWidth-1:0] write_index,
    output logic [LINE_ADDR_W-1:0] write_line,
    output logic                   write_reissue,
    input  logic                   write_done_valid,
    input  logic [ IndexWidth-1:0] write_done_index,
    input  logic                   write_done_error,

    // Return of a twice-failed line to the cache as poisoned
    output logic [Depth-1:0] putback_request,
    input logic putback_grant_valid,
    input logic [IndexWidth-1:0] putback_grant_index,
    input logic putback_done_valid,  // put-back pass in P3
    input logic [IndexWidth-1:0] putback_done_index,
    input logic putback_done_written,  // the way was allocated
    input logic putback_done_dropped,  // no way can take the line
    input logic [SLC_WAY_W-1:0] putback_done_way,
    output logic read_putback,  // the data request writes the cache
    input logic putback_write_done_valid,
    input logic [DBUF_LINE_W-1:0] putback_write_done_buffer_line,

    // Put-back of a tracker or SF victim-buffer line, one at a time
    input  logic                   owner_valid,
    input  logic [DBUF_LINE_W-1:0] owner_buffer_line,
    input  logic [LINE_ADDR_W-1:0] owner_line,
    output logic [      Depth-1:0] entry_owner,        // entry puts back an owner's line
    output logic                   owner_storing,      // its cache write taken, not yet done
    input  logic                   owner_write_done,
    output logic                   owner_done
);

  typedef enum logic [3:0] {
    EVICT_FREE          = 4'd0,
    EVICT_READ          = 4'd1,  // read request not yet taken
    EVICT_READ_WAIT     = 4'd2,
    EVICT_WRITE         = 4'd3,  // write request not yet taken
    EVICT_WRITE_WAIT    = 4'd4,
    EVICT_PUTBACK       = 4'd5,  // put-back pass not yet picked
    EVICT_PUTBACK_PASS  = 4'd6,
    EVICT_PUTBACK_STORE = 4'd7,  // cache write request not yet taken
    EVICT_PUTBACK_WAIT  = 4'd8
  } evict_state_e;

  evict_state_e [      Depth-1:0]                state_q;
  logic         [      Depth-1:0][SLC_SET_W-1:0] set_q;
  logic         [      Depth-1:0][SLC_WAY_W-1:0] way_q;
  logic         [      Depth-1:0]                reissued_q;
  logic         [      Depth-1:0]                free_q;
  logic         [      Depth-1:0]                owner_q;
  logic         [      Depth-1:0][    Depth-1:0] ahead_q;  // older put-back of the same set
  logic                                          owner_taken_q;
  logic                                          owner_done_q;

  // ALLOCATION AND LINE COMPARE
  // An owner's put-back takes a free entry in a cycle with no victim push. A pass checks for a
  // free entry before it pushes, so the victim cannot be refused.
  // The last free entry is kept for the dirty victim of a put-back pass. Owners and other passes
  // stop at one free entry, so a full queue always holds a put-back whose cache write frees it.
  logic         [      Depth-1:0]                free_entries;
  logic         [      Depth-1:0]                push_onehot;
  logic                                          owner_push;
  logic                                          queue_push;
  logic         [LINE_ADDR_W-1:0]                queue_push_line;
  logic         [  SLC_SET_W-1:0]                owner_set;

  assign owner_push = owner_valid && !owner_taken_q && !owner_done_q && !push_valid && !nearly_full;
  assign queue_push = push_valid || owner_push;
  assign queue_push_line = push_valid ? push_line : owner_line;
  assign owner_set = owner_line[SLC_SET_W-1:0] & SLC_SET_W'(CFG.slc_sets - 1);

  always_comb begin
    for (int k = 0; k < Depth; k++) begin
      free_entries[k] = (state_q[k] == EVICT_FREE);
    end
  end

  jun_buffer_queue #(
      .DEPTH  (Depth),
      .INDEX_W(IndexWidth),
      .COUNT_W(CountWidth)
  ) u_queue (
      .clk               (clk),
      .rst_n             (rst_n),
      .entry_free        (free_entries),
      .entry_valid       (entry_valid),
      .push_valid        (queue_push),
      .push_line         (queue_push_line),
      .push_onehot       (push_onehot),
      .count             (count),
      .full              (full),
      .entry_line        (entry_line),
      .compare_valid     (compare_valid),
      .compare_line      (compare_line),
      .compare_skip      (1'b0),
      .compare_skip_index('0),
      .match             (match),
      .match_index       (match_index)
  );

  assign nearly_full = (free_entries & (free_entries - Depth'(1))) == '0;

  // READ ISSUE
  // Each request is held in a register until taken, so its fields stay stable while valid.
  // A put-back cache write waits for the eviction reads still to be requested when its pass
  // wrote the way, its own victim's among them, because the way may hold a dirty line not yet
  // read out and the cache banks serve requests in order. Later victims are of other ways, as
  // the way stays held until the write is done. The write can be chosen while its last read is
  // on offer, because the offer register loads it only once that read is taken.
  logic [        Depth-1:0][Depth-1:0] reads_ahead_q;  // reads the cache write waits for
  logic [        Depth-1:0]            read_offered;
  logic [        Depth-1:0]            read_taken;
  logic [        Depth-1:0]            reads_pending;
  logic [        Depth-1:0]            read_candidates;
  logic [ArbIndexWidth-1:0]            read_index;
  logic                                read_take;

  always_comb begin
    for (int k = 0; k < Depth; k++) begin
      read_offered[k] = read_valid && read_index == ArbIndexWidth'(k);
      read_taken[k] = read_offered[k] && read_take;
      reads_pending[k] = (state_q[k] == EVICT_READ && !read_taken[k])
          || (push_valid && push_onehot[k]);
      read_candidates[k] = state_q[k] == EVICT_READ
          || (state_q[k] == EVICT_PUTBACK_STORE && (reads_ahead_q[k] & ~read_offered) == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_ahead_q <= '0;
    end else begin
      for (int k = 0; k < Depth; k++) begin
        if (state_q[k] == EVICT_PUTBACK_PASS && putback_done_valid
            && putback_done_index == IndexWidth'(k) && putback_done_written) begin
          reads_ahead_q[k] <= reads_pending;
        end else begin
          reads_ahead_q[k] <= reads_ahead_q[k] & ~read_taken;
        end
      end
    end
  end

  jun_buffer_offer #(
      .N(Depth)
  ) u_read_offer (
      .clk       (clk),
      .rst_n     (rst_n),
      .candidates(read_candidates),
      .valid     (read_valid),
      .ready     (read_ready),
      .index     (read_index),
      .take      (read_take)
  );

  assign read_set = set_q[read_index];
  assign read_way = way_q[read_index];
  assign read_buffer_line = owner_q[read_index] ? owner_buffer_line
      : DBUF_LINE_W'(DBUF_EVICT_BASE) + DBUF_LINE_W'(read_index);
  assign read_putback = (state_q[read_index] == EVICT_PUTBACK_STORE);

  // WRITE ISSUE
  logic [        Depth-1:0] write_candidates;
  logic [ArbIndexWidth-1:0] write_offer_index;
  logic                     write_take;

  always_comb begin
    for (int k = 0; k < Depth; k++) begin
      write_candidates[k] = (state_q[k] == EVICT_WRITE);
    end
  end

  jun_buffer_offer #(
      .N(Depth)
  ) u_write_offer (
      .clk       (clk),
      .rst_n     (rst_n),
      .candidates(write_candidates),
      .valid     (write_valid),
      .ready     (write_ready),
      .index     (write_offer_index),
      .take      (write_take)
  );

  always_comb begin
    write_index                    = '0;
    write_index[ArbIndexWidth-1:0] = write_offer_index;
  end

  assign write_line    = entry_line[write_offer_index];
  assign write_reissue = reissued_q[write_offer_index];

  // ENTRY STATE
  logic [DBUF_LINE_W-1:0] done_offset;

  logic [DBUF_LINE_W-1:0] store_offset;

  assign done_offset  = read_done_buffer_line - DBUF_LINE_W'(DBUF_EVICT_BASE);
  assign store_offset = putback_write_done_buffer_line - DBUF_LINE_W'(DBUF_EVICT_BASE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= '{default: EVICT_FREE};
      set_q      <= '0;
      way_q      <= '0;
      reissued_q <= '0;
      free_q     <= '0;
      owner_q    <= '0;
    end else begin
      free_q <= '0;
      for (int k = 0; k < Depth; k++) begin
        unique case (state_q[k])
          EVICT_FREE: begin
            owner_q[k] <= 1'b0;
            if (push_onehot[k]) begin
              state_q[k]    <= owner_push ? EVICT_PUTBACK : EVICT_READ;
              set_q[k]      <= owner_push ? owner_set : push_set;
              way_q[k]      <= push_way;
              reissued_q[k] <= 1'b0;
              owner_q[k]    <= owner_push;
            end
          end
          EVICT_READ: begin
            if (read_take && read_index == ArbIndexWidth'(k)) begin
              state_q[k] <= EVICT_READ_WAIT;
            end
          end
          EVICT_READ_WAIT: begin
            if (read_done_valid && done_offset == DBUF_LINE_W'(k)) begin
              state_q[k] <= EVICT_WRITE;
            end
          end
          EVICT_WRITE: begin
            if (write_take && write_offer_index == ArbIndexWidth'(k)) begin
              state_q[k] <= EVICT_WRITE_WAIT;
            end
          end
          EVICT_WRITE_WAIT: begin
            // A failed write is reissued once from the buffered line. A second failure hands
            // the line back to the cache, and the entry keeps blocking its line until then.
            if (write_done_valid && write_done_index == IndexWidth'(k)) begin
              if (!write_done_error) begin
                state_q[k] <= EVICT_FREE;
                free_q[k]  <= 1'b1;
              end else if (!reissued_q[k]) begin
                state_q[k]    <= EVICT_WRITE;
                reissued_q[k] <= 1'b1;
              end else begin
                state_q[k] <= EVICT_PUTBACK;
              end
            end
          end
          EVICT_PUTBACK: begin
            if (putback_grant_valid && putback_grant_index == IndexWidth'(k)) begin
              state_q[k] <= EVICT_PUTBACK_PASS;
            end
          end
          // The pass writes the poisoned tag into a way, replays, or drops a line that no way
          // can take. The way replaces the one the line was evicted from.
          EVICT_PUTBACK_PASS: begin
            if (putback_done_valid && putback_done_index == IndexWidth'(k)) begin
              if (putback_done_written) begin
                state_q[k] <= EVICT_PUTBACK_STORE;
                way_q[k]   <= putback_done_way;
              end else if (putback_done_dropped) begin
                state_q[k] <= EVICT_FREE;
                free_q[k]  <= 1'b1;
              end else begin
                state_q[k] <= EVICT_PUTBACK;
              end
            end
          end
          EVICT_PUTBACK_STORE: begin
            if (read_take && read_index == ArbIndexWidth'(k)) begin
              state_q[k] <= EVICT_PUTBACK_WAIT;
            end
          end
          // The buffer line is read by the cache write, so the entry is kept until it is done
          EVICT_PUTBACK_WAIT: begin
            if (owner_q[k] ? owner_write_done
                : putback_write_done_valid && store_offset == DBUF_LINE_W'(k)) begin
              state_q[k] <= EVICT_FREE;
              free_q[k]  <= 1'b1;
            end
          end
          default: state_q[k] <= EVICT_FREE;
        endcase
      end
    end
  end

  // OWNER ANSWER
  // The owner is answered the cycle after its entry leaves and drops its request a cycle
  // later, so no new put-back is taken in between.
  logic owner_leaves;

  assign owner_leaves = |(free_q & owner_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_taken_q <= 1'b0;
      owner_done_q  <= 1'b0;
    end else begin
      owner_done_q <= owner_leaves;
      if (owner_push) owner_taken_q <= 1'b1;
      else if (owner_leaves) owner_taken_q <= 1'b0;
    end
  end

  assign owner_done = owner_done_q;

  always_comb begin
    owner_storing = 1'b0;
    for (int k = 0; k < Depth; k++) begin
      if (owner_q[k] && state_q[k] == EVICT_PUTBACK_WAIT) owner_storing = 1'b1;
    end
  end

  // PUT-BACK ORDER
  // The lines of one set take their put-back passes in the order they failed twice. A pass can
  // wait for the last free entry while younger victims of the set fail in turn, and those must
  // not take the ways ahead of it.
  logic [Depth-1:0] putback_waiting;
  logic [Depth-1:0] putback_enter;

  always_comb begin
    for (int k = 0; k < Depth; k++) begin
      putback_waiting[k] = state_q[k] inside {EVICT_PUTBACK, EVICT_PUTBACK_PASS};
      putback_enter[k] = (state_q[k] == EVICT_FREE && push_onehot[k] && owner_push)
          || (state_q[k] == EVICT_WRITE_WAIT && write_done_valid
              && write_done_index == IndexWidth'(k) && write_done_error && reissued_q[k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= '0;
    end else begin
      for (int k = 0; k < Depth; k++) begin
        for (int j = 0; j < Depth; j++) begin
          if (putback_enter[k]) begin
            ahead_q[k][j] <= putback_waiting[j]
                && set_q[j] == (state_q[k] == EVICT_FREE ? owner_set : set_q[k]);
          end else if (!putback_waiting[j]) begin
            ahead_q[k][j] <= 1'b0;
          end
        end
      end
    end
  end

  // OUTPUTS
  always_comb begin
    for (int k = 0; k < Depth; k++) begin
      entry_unread[k]    = (state_q[k] == EVICT_READ);
      putback_request[k] = (state_q[k] == EVICT_PUTBACK) && ahead_q[k] == '0;
    end
  end

  assign entry_owner = owner_q;
  assign entry_set   = set_q;
  assign entry_way   = way_q;
  assign free        = free_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_read_stable :
  assert property (read_valid && !read_ready |=> read_valid && $stable(
      {read_set, read_way, read_buffer_line, read_putback}
  ))
  else $error("jun_slc_tag_evict: read request dropped or changed while waiting");

  a_write_stable :
  assert property (write_valid && !write_ready |=> write_valid && $stable(
      {write_index, write_line, write_reissue}
  ))
  else $error("jun_slc_tag_evict: write request dropped or changed while waiting");

  a_read_done_expected :
  assert property (read_done_valid && read_done_buffer_line >= DBUF_LINE_W'(DBUF_EVICT_BASE)
                   && done_offset < DBUF_LINE_W'(Depth) |-> state_q[done_offset] == EVICT_READ_WAIT)
  else $error("jun_slc_tag_evict: read completion for line %0d not awaited", read_done_buffer_line);

  a_write_done_expected :
  assert property (write_done_valid |-> state_q[write_done_index] == EVICT_WRITE_WAIT)
  else $error("jun_slc_tag_evict: write completion for entry %0d not awaited", write_done_index);

  a_putback_grant_expected :
  assert property (putback_grant_valid |-> state_q[putback_grant_index] == EVICT_PUTBACK)
  else $error("jun_slc_tag_evict: put-back pass of entry %0d not requested", putback_grant_index);

  a_putback_done_expected :
  assert property (putback_done_valid |-> state_q[putback_done_index] == EVICT_PUTBACK_PASS)
  else $error("jun_slc_tag_evict: put-back outcome for entry %0d with no pass", putback_done_index);

  a_putback_outcome :
  assert property (putback_done_valid |-> !(putback_done_written && putback_done_dropped))
  else $error("jun_slc_tag_evict: put-back both written and dropped");

  a_store_done_expected :
  assert property (putback_write_done_valid |-> store_offset < DBUF_LINE_W'(Depth)
                   && state_q[store_offset] == EVICT_PUTBACK_WAIT)
  else
    $error(
        "jun_slc_tag_evict: cache write completion for line %0d not awaited",
        putback_write_done_buffer_line
    );

  a_owner_write_done_expected :
  assert property (owner_write_done |-> owner_storing)
  else $error("jun_slc_tag_evict: owner cache write completion not awaited");

  a_owner_held :
  assert property (owner_taken_q |-> owner_valid && $stable(owner_buffer_line))
  else $error("jun_slc_tag_evict: owner put-back request dropped while served");

  a_one_owner :
  assert property ($onehot0(owner_q))
  else $error("jun_slc_tag_evict: entries %b put back owners' lines", owner_q);

  // The entry kept for put-back victims needs a second one for every other push
  if (Depth < 2) begin : gen_depth_check
    $error("jun_slc_tag_evict: the eviction queue needs at least two entries");
  end

  // Progress of the put-back passes: a full queue must free an entry without the SN
  logic putback_storing;

  always_comb begin
    putback_storing = 1'b0;
    for (int k = 0; k < Depth; k++) begin
      if (state_q[k] inside {EVICT_PUTBACK_STORE, EVICT_PUTBACK_WAIT}) putback_storing = 1'b1;
    end
  end

  a_full_frees_itself :
  assert property (full |-> putback_storing)
  else $error("jun_slc_tag_evict: queue full with no put-back cache write to free an entry");

  a_putback_in_order :
  assert property (putback_grant_valid |-> ahead_q[putback_grant_index] == '0)
  else
    $error(
        "jun_slc_tag_evict: put-back of entry %0d ahead of an older one of its set",
        putback_grant_index
    );

  a_store_after_reads :
  assert property (read_take && read_putback |-> (reads_ahead_q[read_index] & entry_unread) == '0)
  else
    $error(
        "jun_slc_tag_evict: cache write of entry %0d taken before reads %b",
        read_index,
        reads_ahead_q[read_index] & entry_unread
    );

  // A read leaves the masks when taken, so they name only reads still to be requested
  for (genvar k = 0; k < Depth; k++) begin : gen_reads_ahead_check
    a_reads_ahead_unread :
    assert property ((reads_ahead_q[k] & ~entry_unread) == '0
                     && (reads_ahead_q[k] == '0 || state_q[k] == EVICT_PUTBACK_STORE))
    else $error("jun_slc_tag_evict: entry %0d waits for reads %b", k, reads_ahead_q[k]);
  end

  a_owner_leaves_reserve :
  assert property (owner_push |-> !nearly_full)
  else $error("jun_slc_tag_evict: owner put-back took the last free entry");

  a_line_in_set :
  assert property (push_valid |-> push_line[$clog2(
      CFG.slc_sets
  )-1:0] == push_set[$clog2(
      CFG.slc_sets
  )-1:0])
  else $error("jun_slc_tag_evict: line %h pushed from set %h", push_line, push_set);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
