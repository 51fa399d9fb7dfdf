// Formal harness of the tracker reservation per QoS class in jun_rxreq, with eight entries and two RNs.
module fv_rxreq_reserve (
    input logic clk,
    input logic rst_n,

    // Free stimulus, made legal below
    input logic                             flit_offer,
    input jun_pkg::req_flit_t               flit_free,
    input logic                             flit_credit_return,  // a PCrdReturn in place of a read
    input logic                             rsp_ready,
    input logic                             release_offer,
    input logic [                      2:0] release_offer_entry,
    input logic [jun_pkg::QOS_CLASSES-1:0][7:0] reserve_offer
);

  import jun_pkg::*;

  localparam jun_cfg_t CFG = fv_cfg_pkg::FV_CFG;

  localparam int unsigned DEPTH = CFG.tracker_depth;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned PAIRS = CFG.rn_count * QOS_CLASSES;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned SUM_W = 10;

  // RESET
  // The link opens four cycles after reset, when the reservation has been loaded.
  logic       reset_done_q;
  logic [2:0] age_q = '0;
  logic       init_done;

  fv_reset u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_done(reset_done_q)
  );

  always_ff @(posedge clk) begin
    if (age_q != 3'd4) age_q <= age_q + 3'd1;
  end

  assign init_done = age_q == 3'd4;

  // QOS_RESERVE is written only while the slice is idle, so it is chosen in the reset cycle and
  // held.
  logic [QOS_CLASSES-1:0][7:0] reserve_q;

  always_ff @(posedge clk) begin
    if (!reset_done_q) reserve_q <= reserve_offer;
  end

  // RESERVATION AFTER THE CLAMP
  // Fields are clipped from class 3 down to what the tracker has left.
  logic [QOS_CLASSES-1:0][SUM_W-1:0] reserved;

  always_comb begin
    logic [SUM_W-1:0] left;
    left = SUM_W'(DEPTH);
    for (int c = QOS_CLASSES - 1; c >= 0; c--) begin
      reserved[c] = (SUM_W'(reserve_q[c]) < left) ? SUM_W'(reserve_q[c]) : left;
      left = left - reserved[c];
    end
  end

  // DUT
  req_flit_t            flit;
  logic                 flit_valid;
  logic                 link_credit_return;
  logic                 alloc_valid;
  alloc_req_t           alloc_req;
  logic [  ENTRY_W-1:0] alloc_entry;
  logic                 release_valid;
  logic [  CLASS_W-1:0] release_class;
  logic                 rsp_valid;
  rsp_flit_t            rsp_flit;
  excl_result_t         excl_result;
  logic                 err_valid;
  err_report_t          err_report;
  logic                 retry_busy;
  logic [         31:0] request_count;
  logic [         31:0] retry_count;
  logic [         31:0] grant_count;
  logic [         31:0] credit_return_count;

  jun_rxreq #(
      .CFG              (CFG),
      .RETRY_QUEUE_DEPTH(4)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done          (init_done),
      .rxreq_flit_valid   (flit_valid),
      .rxreq_flit         (flit),
      .rxreq_credit_return(link_credit_return),
      .reserved           ('{reserve_q[0], reserve_q[1], reserve_q[2], reserve_q[3]}),
      .alloc_valid        (alloc_valid),
      .alloc_req          (alloc_req),
      .alloc_entry        (alloc_entry),
      .release_valid      (release_valid),
      .release_class      (release_class),
      .rsp_valid          (rsp_valid),
      .rsp_ready          (rsp_ready),
      .rsp_flit           (rsp_flit),
      .pass_valid         (1'b0),
      .pass_req           ('0),
      .entry_info         ('0),
      .excl_result        (excl_result),
      .excl_update        (1'b0),
      .err_valid          (err_valid),
      .err_report         (err_report),
      .retry_busy         (retry_busy),
      .request_count      (request_count),
      .retry_count        (retry_count),
      .grant_count        (grant_count),
      .credit_return_count(credit_return_count)
  );

  // SHADOW TRACKER AND RN CREDITS
  // Written from the interface: an entry is live from its allocation to its release, and an RN
  // holds a credit from the PCrdGrant it receives until it sends the request or PCrdReturn that
  // uses it.
  logic [DEPTH-1:0]              live_q;
  logic [DEPTH-1:0][CLASS_W-1:0] class_q;
  logic [  PAIRS-1:0][COUNT_W-1:0] credit_q;
  logic [COUNT_W-1:0]            link_credits_q;

  // LEGAL STIMULUS
  // The RN sends only with a link credit, from RN 0, 1 or 2 (2 is unknown), and a request
  // without retry or a PCrdReturn only while its pair holds a credit. Fields that the class
  // accounting does not read are zero, to keep the link buffer small.
  logic              send_pair_held;
  logic [COUNT_W-1:0] send_pair;
  logic              send_uses_credit;
  logic              grant_seen;
  logic [COUNT_W-1:0] grant_pair;

  always_comb begin
    flit = '0;
    flit.qos = flit_free.qos;
    flit.src_id = NODE_ID_W'(flit_free.src_id[1:0] == 2'd3 ? 2'd2 : flit_free.src_id[1:0]);
    flit.opcode = flit_credit_return ? PCRD_RETURN : READ_NO_SNP;
    flit.pcrd_type = PCRD_TYPE_W'(flit_free.pcrd_type[CLASS_W-1:0]);
    flit.allow_retry = flit_credit_return ? 1'b0 : flit_free.allow_retry;
    send_pair = COUNT_W'({flit.src_id[0], flit_credit_return ? flit.pcrd_type[CLASS_W-1:0]
                                                           : qos_class(flit.qos)});
    send_uses_credit = !flit.allow_retry;
    send_pair_held = flit.src_id < NODE_ID_W'(CFG.rn_count) && credit_q[send_pair] != '0;
  end

  // An RN has a bounded number of requests open, so retries pending and flits on the link
  // stay under RETRY_LIMIT. This keeps the unit's counts from wrapping.
  localparam int unsigned RETRY_LIMIT = 11;
  logic [COUNT_W-1:0] in_flight_q;
  logic [SUM_W-1:0] pending_total;

  always_comb begin
    pending_total = '0;
    for (int c = 0; c < QOS_CLASSES; c++) begin
      pending_total = pending_total + SUM_W'(u_dut.u_retry.pending_retries[c]);
    end
  end

  assign flit_valid = flit_offer && link_credits_q != '0 && (!send_uses_credit || send_pair_held)
      && pending_total + SUM_W'(in_flight_q) < SUM_W'(RETRY_LIMIT);

  assign grant_seen = rsp_valid && rsp_ready && rsp_flit.opcode == PCRD_GRANT;
  assign grant_pair = COUNT_W'({rsp_flit.tgt_id[0], rsp_flit.pcrd_type[CLASS_W-1:0]});

  // The tracker gives the lowest free entry
  logic [DEPTH-1:0] lowest_free;
  logic [INDEX_W-1:0] free_index;
  logic release_legal;

  always_comb begin
    lowest_free = ~live_q & (live_q + 1'b1);
    free_index = '0;
    for (int e = 0; e < DEPTH; e++) if (lowest_free[e]) free_index = free_index | INDEX_W'(e);
  end

  assign alloc_entry   = ENTRY_W'(free_index);
  assign release_legal = live_q[release_offer_entry[INDEX_W-1:0]];
  assign release_valid = release_offer && release_legal;
  assign release_class = class_q[release_offer_entry[INDEX_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q         <= '0;
      class_q        <= '0;
      credit_q       <= '0;
      link_credits_q <= '0;
      in_flight_q    <= '0;
    end else begin
      if (release_valid) live_q[release_offer_entry[INDEX_W-1:0]] <= 1'b0;
      if (alloc_valid && lowest_free != '0) begin
        live_q[free_index]  <= 1'b1;
        class_q[free_index] <= alloc_req.req.qos_class;
      end
      for (int p = 0; p < PAIRS; p++) begin
        credit_q[p] <= credit_q[p] + COUNT_W'(grant_seen && grant_pair == COUNT_W'(p))
            - COUNT_W'(flit_valid && send_uses_credit && send_pair == COUNT_W'(p));
      end
      link_credits_q <= link_credits_q + COUNT_W'(link_credit_return) - COUNT_W'(flit_valid);
      in_flight_q <= in_flight_q + COUNT_W'(flit_valid)
          - COUNT_W'(u_dut.request_valid && u_dut.request_ready);
    end
  end

  // CREDITS GRANTED PER CLASS
  // Counted where jun_rxreq grants a credit and where a request or PCrdReturn uses one, as the
  // assertion at the end of the unit counts them
  logic [QOS_CLASSES-1:0][COUNT_W-1:0] credit_check_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_check_q <= '0;
    end else begin
      for (int c = 0; c < QOS_CLASSES; c++) begin
        credit_check_q[c] <= credit_check_q[c]
            + COUNT_W'(u_dut.grant_fire && u_dut.head.qos_class == CLASS_W'(c))
            - COUNT_W'((u_dut.credit_used || u_dut.credit_returned)
                       && u_dut.request_class == CLASS_W'(c));
      end
    end
  end

  // HELD PER CLASS
  // A class holds its live entries and the credits granted to it
  logic [QOS_CLASSES-1:0][SUM_W-1:0] held;
  logic [SUM_W-1:0] claimed;  // held, or the reservation where that is larger

  always_comb begin
    held = '0;
    for (int e = 0; e < DEPTH; e++) begin
      held[class_q[e]] = held[class_q[e]] + SUM_W'(live_q[e]);
    end
    claimed = '0;
    for (int c = 0; c < QOS_CLASSES; c++) begin
      held[c] = held[c] + SUM_W'(credit_check_q[c]);
      claimed = claimed + ((held[c] > reserved[c]) ? held[c] : reserved[c]);
    end
  end

  // INDUCTION HELPERS
  // The unit's own counts: what a class holds from its reservation and from the pool, which
  // runs one cycle behind a release. Pair credits add up to the class credits, and the loaded
  // reservation is the clamped field once the link is open.
  logic [QOS_CLASSES-1:0][SUM_W-1:0] unit_held;
  logic [QOS_CLASSES-1:0][SUM_W-1:0] pair_credits;
  logic [SUM_W-1:0] reserved_total;
  logic [SUM_W-1:0] pool_total;
  logic [QOS_CLASSES-1:0] counts_match;
  logic [QOS_CLASSES-1:0] unit_counts_sane;
  logic [QOS_CLASSES-1:0] loaded;
  logic [QOS_CLASSES-1:0] loaded_next;
  logic [QOS_CLASSES-1:0] fields_match;

  always_comb begin
    reserved_total = '0;
    pool_total = SUM_W'(u_dut.pool_free);
    pair_credits = '0;
    for (int p = 0; p < PAIRS; p++) begin
      pair_credits[p%QOS_CLASSES] = pair_credits[p%QOS_CLASSES] + SUM_W'(u_dut.u_retry.grant_credits[p]);
    end
    for (int c = 0; c < QOS_CLASSES; c++) begin
      reserved_total = reserved_total + reserved[c];
      pool_total = pool_total + SUM_W'(u_dut.pool_held[c]);
      unit_held[c] = SUM_W'(u_dut.active_reserved[c]) - SUM_W'(u_dut.reserved_left[c])
          + SUM_W'(u_dut.pool_held[c]);
      counts_match[c] = held[c] + SUM_W'(u_dut.release_held && u_dut.release_held_class == CLASS_W'(c))
          == unit_held[c] && pair_credits[c] == SUM_W'(credit_check_q[c]);
      unit_counts_sane[c] = u_dut.reserved_left[c] <= u_dut.active_reserved[c]
          && (u_dut.pool_held[c] == '0 || u_dut.reserved_left[c] == '0);
      loaded_next[c] = SUM_W'(u_dut.next_reserved[c]) == reserved[c];
      fields_match[c] = u_dut.reserved_field[c] == reserve_q[c];
      loaded[c] = fields_match[c] && loaded_next[c]
          && SUM_W'(u_dut.active_reserved[c]) == reserved[c];
    end
  end

  // Every pair waiting in the grant queue belongs to an RN that exists, and the pending count
  // of a class is its retries in the queue and in the overflow
  localparam int unsigned TAIL_DEPTH = 3;
  localparam int unsigned QUEUED_W = 24;
  logic queued_pairs_known;
  logic [QOS_CLASSES-1:0][QUEUED_W-1:0] queued;  // wide enough that no count wraps
  logic [QOS_CLASSES-1:0] pending_match;
  logic [PAIRS-1:0] overflow_sane;

  // Place of a tail slot behind the read pointer, in a FIFO of three
  function automatic logic [2:0] slot_offset(input logic [1:0] slot, input logic [1:0] read);
    return (slot >= read) ? 3'(slot - read) : 3'(slot) + 3'd3 - 3'(read);
  endfunction

  logic [2:0] tail_write_expected;

  always_comb begin
    tail_write_expected = 3'(u_dut.u_retry.u_retry_queue.u_tail.read_pointer_q)
        + 3'(u_dut.u_retry.u_retry_queue.u_tail.count_q);
    if (tail_write_expected >= 3'd3) tail_write_expected = tail_write_expected - 3'd3;
  end

  always_comb begin
    queued = '0;
    queued_pairs_known = 1'b1;
    if (u_dut.u_retry.u_retry_queue.head_valid_q) begin
      queued[u_dut.u_retry.u_retry_queue.head_q.qos_class] += QUEUED_W'(1);
      if (u_dut.u_retry.u_retry_queue.head_q.rn >= RN_ID_W'(CFG.rn_count)) queued_pairs_known = 1'b0;
    end
    for (int i = 0; i < TAIL_DEPTH; i++) begin
      if (slot_offset(2'(i), u_dut.u_retry.u_retry_queue.u_tail.read_pointer_q)
          < 3'(u_dut.u_retry.u_retry_queue.u_tail.count_q)) begin
        queued[u_dut.u_retry.u_retry_queue.u_tail.storage[i].qos_class] += QUEUED_W'(1);
        if (u_dut.u_retry.u_retry_queue.u_tail.storage[i].rn >= RN_ID_W'(CFG.rn_count)) begin
          queued_pairs_known = 1'b0;
        end
      end
    end
    for (int p = 0; p < PAIRS; p++) begin
      queued[p%QOS_CLASSES] += QUEUED_W'(u_dut.u_retry.overflow_left[p]);
      overflow_sane[p] = u_dut.u_retry.overflow_waiting[p] == (u_dut.u_retry.overflow_left[p] != '0)
          && (!u_dut.u_retry.requeued_q[p] || u_dut.u_retry.overflow_count[p] != '0);
    end
    for (int c = 0; c < QOS_CLASSES; c++) begin
      pending_match[c] = QUEUED_W'(u_dut.u_retry.pending_retries[c]) == queued[c];
    end
  end

  // PROPERTIES
  always_comb begin
    h_start : assert (reset_done_q || age_q == 3'd0);
    if (reset_done_q && rst_n) begin
      // The tracker is never asked for an entry it does not have
      a_alloc_has_entry : assert (!alloc_valid || lowest_free != '0);

      // What every class holds, with the unused part of each reservation, fits the tracker, so
      // no class finds its reserved entries taken by another
      a_reserve_kept : assert (claimed <= SUM_W'(DEPTH));

      h_age : assert (age_q <= 3'd4 && age_q != 3'd0);
      h_closed : assert (init_done || (live_q == '0 && credit_check_q == '0 && !u_dut.request_valid
                                       && !u_dut.head_valid && !u_dut.release_held
                                       && u_dut.u_retry.u_retry_queue.u_tail.count_q == '0
                                       && pending_total == '0 && u_dut.u_retry.overflow_total == '0
                                       && u_dut.u_retry.overflow_waiting == '0
                                       && u_dut.u_retry.requeued_q == '0));
      h_link_closed : assert (init_done || (link_credits_q == '0 && !link_credit_return
                                            && u_dut.u_buffer.gen_head_register.u_buffer.u_tail.count_q == '0));
      h_fields : assert (age_q < 3'd2 || fields_match == '1);
      h_next : assert (age_q < 3'd3 || (loaded_next == '1
                                        && SUM_W'(u_dut.next_pool) == SUM_W'(DEPTH) - reserved_total));
      h_queue : assert (queued_pairs_known && u_dut.u_retry.u_retry_queue.u_tail.count_q <= 2'd3
                        && u_dut.u_retry.u_retry_queue.u_tail.read_pointer_q < 2'd3
                        && 3'(u_dut.u_retry.u_retry_queue.u_tail.write_pointer_q) == tail_write_expected
                        && (u_dut.u_retry.u_retry_queue.u_tail.count_q == '0
                            || u_dut.u_retry.u_retry_queue.head_valid_q));
      h_counts : assert (counts_match == '1 && unit_counts_sane == '1);
      h_pending : assert (pending_match == '1 && overflow_sane == '1);
      h_bound : assert (pending_total + SUM_W'(in_flight_q) <= SUM_W'(RETRY_LIMIT)
                        && u_dut.u_retry.pending_retries[0] <= 17'(RETRY_LIMIT)
                        && u_dut.u_retry.pending_retries[1] <= 17'(RETRY_LIMIT)
                        && u_dut.u_retry.pending_retries[2] <= 17'(RETRY_LIMIT)
                        && u_dut.u_retry.pending_retries[3] <= 17'(RETRY_LIMIT)
                        && in_flight_q == COUNT_W'(u_dut.u_buffer.gen_head_register.u_buffer.head_valid_q)
                           + COUNT_W'(u_dut.u_buffer.gen_head_register.u_buffer.u_tail.count_q)
                        && link_credits_q <= COUNT_W'(CFG.link_depth)
                        && in_flight_q <= COUNT_W'(CFG.link_depth)
                        && COUNT_W'(u_dut.u_buffer.owed_q) <= COUNT_W'(CFG.link_depth)
                        && link_credits_q + in_flight_q + COUNT_W'(u_dut.u_buffer.owed_q)
                           + COUNT_W'(link_credit_return) == COUNT_W'(CFG.link_depth)
                        && u_dut.u_buffer.gen_head_register.u_buffer.u_tail.count_q <= 1'd1
                        && (u_dut.u_buffer.gen_head_register.u_buffer.u_tail.count_q == '0
                            || u_dut.u_buffer.gen_head_register.u_buffer.head_valid_q));
      h_pool : assert (pool_total == SUM_W'(u_dut.active_pool));
      h_loaded : assert (!init_done || (loaded == '1
                                        && SUM_W'(u_dut.next_pool) == SUM_W'(DEPTH) - reserved_total
                                        && SUM_W'(u_dut.active_pool) == SUM_W'(DEPTH) - reserved_total));
    end
  end

endmodule
