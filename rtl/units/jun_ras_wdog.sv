// Watchdog: tick prescaler, SN wait timers that abort, and RN wait timers that only report.
module jun_ras_wdog
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    parameter int unsigned RN_WAITS = 3,
    localparam int unsigned Slots = CFG.sn_slots,
    localparam int unsigned Victims = CFG.sf_victim_depth,
    localparam int unsigned Owners = TRACKER_MAX + SF_VICTIM_MAX,
    localparam int unsigned OwnerW = $clog2(Owners),
    localparam int unsigned VictimW = $clog2(SF_VICTIM_MAX),
    localparam int unsigned WaitW = $clog2(RN_WAITS)
) (
    input logic clk,
    input logic rst_n,

    input logic [15:0] tick_cycles,  // zero is handled as one
    input logic [15:0] limit_ticks,  // zero turns the watchdog off

    // SN waits, one per slot
    input  logic [Slots-1:0] sn_wait_start,
    input  logic [Slots-1:0] sn_wait_stop,
    output logic [Slots-1:0] sn_wait_abort,

    // RN waits, per tracker entry and awaited message
    input logic [TRACKER_MAX-1:0][RN_WAITS-1:0] rn_wait_start,
    input logic [TRACKER_MAX-1:0][RN_WAITS-1:0] rn_wait_stop,

    // Snoop response waits of back-invalidations, per SF victim buffer entry, registered
    input logic [Victims-1:0] victim_wait_start,
    input logic [Victims-1:0] victim_wait_stop,

    // Owners of the waits and their releases
    input logic [TRACKER_MAX-1:0][LINE_ADDR_W-1:0] entry_line,
    input logic [TRACKER_MAX-1:0][  NODE_ID_W-1:0] entry_source,
    input logic                                    release_valid,
    input logic [    ENTRY_W-1:0]                  release_entry,
    input logic [    Victims-1:0][LINE_ADDR_W-1:0] victim_line,
    input logic [    Victims-1:0]                  victim_free,

    // Ended RN waits, one at a time
    output logic                   rn_expired,     // at least one RN wait ended this cycle
    output logic                   rn_dropped,     // an ended RN wait was not reported
    output logic                   timeout_valid,
    input  logic                   timeout_ready,
    output logic [     OwnerW-1:0] timeout_owner,  // tracker entry or victim snoop ID
    output logic [      WaitW-1:0] timeout_wait,
    output logic [LINE_ADDR_W-1:0] timeout_line,
    output logic [  NODE_ID_W-1:0] timeout_source  // requester of a tracker entry
);

  localparam int unsigned CountW = 16;
  localparam int unsigned Entries = CFG.tracker_depth;

  // LIMITS
  logic [CountW-1:0] tick_last_q;
  logic [CountW-1:0] limit_last_q;
  logic              enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_last_q  <= '0;
      limit_last_q <= '0;
      enable_q     <= 1'b0;
    end else begin
      tick_last_q  <= (tick_cycles == '0) ? '0 : tick_cycles - 1'b1;
      limit_last_q <= (limit_ticks == '0) ? '0 : limit_ticks - 1'b1;
      enable_q     <= (limit_ticks != '0);
    end
  end

  // TICK PRESCALER
  // The compare is not an equality, so a shorter tick written at run time takes effect at once.
  logic [CountW-1:0] prescale_q;
  logic              tick_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_q <= '0;
      tick_q     <= 1'b0;
    end else if (prescale_q >= tick_last_q) begin
      prescale_q <= '0;
      tick_q     <= 1'b1;
    end else begin
      prescale_q <= prescale_q + 1'b1;
      tick_q     <= 1'b0;
    end
  end

  // SN WAITS
  for (genvar slot = 0; slot < Slots; slot++) begin : gen_sn_wait
    jun_ras_timer #(
        .COUNT_W(CountW)
    ) u_timer (
        .clk       (clk),
        .rst_n     (rst_n),
        .start     (sn_wait_start[slot]),
        .stop      (sn_wait_stop[slot]),
        .tick      (tick_q),
        .enable    (enable_q),
        .limit_last(limit_last_q),
        .expire    (sn_wait_abort[slot])
    );
  end

  // RN WAIT STAGE
  // Start and stop come late in the cycle from the tracker, so RN waits are timed one cycle
  // behind. The tick and the limits are delayed with them, so that every wait counts the same
  // tick boundaries and ends one cycle later than it would undelayed.
  logic [TRACKER_MAX-1:0][RN_WAITS-1:0] rn_wait_start_q;
  logic [TRACKER_MAX-1:0][RN_WAITS-1:0] rn_wait_stop_q;
  logic                                 rn_tick_q;
  logic                                 rn_enable_q;
  logic [     CountW-1:0]               rn_limit_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rn_wait_start_q <= '0;
      rn_wait_stop_q  <= '0;
      rn_tick_q       <= 1'b0;
      rn_enable_q     <= 1'b0;
      rn_limit_last_q <= '0;
    end else begin
      rn_wait_start_q <= rn_wait_start;
      rn_wait_stop_q  <= rn_wait_stop;
      rn_tick_q       <= tick_q;
      rn_enable_q     <= enable_q;
      rn_limit_last_q <= limit_last_q;
    end
  end

  // RN WAITS
  // Owners are numbered as snoop IDs: tracker entries, then SF victim buffer entries, which
  // wait only for snoop responses. Back-invalidation waits arrive registered, so they skip the
  // stage and stay in step with the delayed tick.
  logic [Owners-1:0][RN_WAITS-1:0] wait_start;
  logic [Owners-1:0][RN_WAITS-1:0] wait_stop;
  logic [Owners-1:0][RN_WAITS-1:0] rn_expire;
  logic [Owners-1:0][RN_WAITS-1:0] pending_q;
  logic [Owners-1:0][RN_WAITS-1:0] pending_clear;
  logic [Owners-1:0]               entry_pending;

  always_comb begin
    wait_start = '0;
    wait_stop  = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      wait_start[entry] = rn_wait_start_q[entry];
      wait_stop[entry]  = rn_wait_stop_q[entry];
    end
    for (int victim = 0; victim < Victims; victim++) begin
      wait_start[TRACKER_MAX+victim][RN_WAIT_SNOOP] = victim_wait_start[victim];
      wait_stop[TRACKER_MAX+victim][RN_WAIT_SNOOP]  = victim_wait_stop[victim];
    end
  end

  for (genvar entry = 0; entry < Owners; entry++) begin : gen_rn_entry
    for (genvar kind = 0; kind < RN_WAITS; kind++) begin : gen_wait
      if (entry < Entries || (entry >= TRACKER_MAX && entry < TRACKER_MAX + Victims
          && kind == RN_WAIT_SNOOP)) begin : gen_timer
        jun_ras_timer #(
            .COUNT_W(CountW)
        ) u_timer (
            .clk       (clk),
            .rst_n     (rst_n),
            .start     (wait_start[entry][kind]),
            .stop      (wait_stop[entry][kind]),
            .tick      (rn_tick_q),
            .enable    (rn_enable_q),
            .limit_last(rn_limit_last_q),
            .expire    (rn_expire[entry][kind])
        );
      end else begin : gen_unused
        assign rn_expire[entry][kind] = 1'b0;
      end
    end
    assign entry_pending[entry] = (pending_q[entry] != '0);
  end

  assign rn_expired = (rn_expire != '0);

  // ENTRY PICK
  // Round robin over entries with an ended wait. The entry in the pick register is masked so
  // that it is not picked twice while its wait is being taken.
  logic [Owners-1:0] pick_request;
  // The grant index is registered, so the one-hot grant is not read.
  // verilator lint_off UNUSEDSIGNAL
  logic [Owners-1:0] pick_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic [OwnerW-1:0] pick_grant_index;
  logic              pick_grant_valid;
  logic              pick_advance;
  logic              pick_valid_q;
  logic [OwnerW-1:0] pick_entry_q;
  logic [Owners-1:0] pick_held;
  logic              out_free;

  always_comb begin
    pick_held = '0;
    pick_held[pick_entry_q] = pick_valid_q;
  end

  assign pick_request = entry_pending & ~pick_held;
  assign pick_advance = pick_grant_valid && (!pick_valid_q || out_free);

  jun_rr_arb #(
      .N(Owners)
  ) u_entry_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (pick_request),
      .advance    (pick_advance),
      .grant      (pick_grant),
      .grant_index(pick_grant_index),
      .grant_valid(pick_grant_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_entry_q <= '0;
    end else if (!pick_valid_q || out_free) begin
      pick_valid_q <= pick_grant_valid;
      pick_entry_q <= pick_grant_index;
    end
  end

  // WAIT PICK
  // The lowest ended wait of the picked entry. The entry can be left with none when a second
  // pick follows the one that took its last wait.
  logic [RN_WAITS-1:0] entry_waits;
  logic                wait_found;
  logic [   WaitW-1:0] wait_index;
  logic                out_valid_q;
  logic [  OwnerW-1:0] out_entry_q;
  logic [   WaitW-1:0] out_wait_q;

  assign entry_waits = pending_q[pick_entry_q];
  assign out_free = !out_valid_q || timeout_ready;

  always_comb begin
    wait_found = 1'b0;
    wait_index = '0;
    for (int index = RN_WAITS - 1; index >= 0; index--) begin
      if (entry_waits[index]) begin
        wait_found = 1'b1;
        wait_index = WaitW'(index);
      end
    end
  end

  always_comb begin
    pending_clear = '0;
    pending_clear[pick_entry_q][wait_index] = pick_valid_q && wait_found && out_free;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_entry_q <= '0;
      out_wait_q  <= '0;
    end else if (out_free) begin
      out_valid_q <= pick_valid_q && wait_found;
      out_entry_q <= pick_entry_q;
      out_wait_q  <= wait_index;
    end
  end

  assign timeout_valid = out_valid_q;
  assign timeout_owner = out_entry_q;
  assign timeout_wait  = out_wait_q;

  // ENDED WAITS
  // An owner keeps the line and requester of its transaction from the end of a wait until its
  // last report leaves the output register, because the entry can be released and given out
  // again meanwhile. A wait of a later transaction that ends before then is not reported and
  // counts as an overflow, so that no record names the wrong transaction.
  logic [Owners-1:0][RN_WAITS-1:0] expire_kept;
  logic [Owners-1:0]               owner_release;
  logic [Owners-1:0]               owner_busy;  // a report pending or in the output register
  logic [Owners-1:0]               owner_dropped;
  logic [Owners-1:0]               released_next;
  logic [Owners-1:0]               released_q;  // released while a report is pending
  logic                            rn_dropped_q;

  always_comb begin
    owner_release = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      owner_release[entry] = release_valid && release_entry == ENTRY_W'(entry);
    end
    for (int victim = 0; victim < Victims; victim++) begin
      owner_release[TRACKER_MAX+victim] = victim_free[victim];
    end
  end

  // The drop and the release mark look at registered state only, which keeps the report
  // handshake out of their paths. A wait that ends in the cycle the earlier transaction's
  // last report is taken is therefore dropped too.
  always_comb begin
    for (int owner = 0; owner < Owners; owner++) begin
      owner_busy[owner] = entry_pending[owner] || (out_valid_q && out_entry_q == OwnerW'(owner));
      owner_dropped[owner] = released_q[owner] && owner_busy[owner] && rn_expire[owner] != '0;
      expire_kept[owner] = owner_dropped[owner] ? '0 : rn_expire[owner];
      released_next[owner] = (released_q[owner] && owner_busy[owner])
          || (owner_release[owner] && (owner_busy[owner] || rn_expire[owner] != '0));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q    <= '0;
      released_q   <= '0;
      rn_dropped_q <= 1'b0;
    end else begin
      pending_q    <= (pending_q & ~pending_clear) | expire_kept;
      released_q   <= released_next;
      rn_dropped_q <= (owner_dropped != '0);
    end
  end

  assign rn_dropped = rn_dropped_q;

  // Line and requester, taken as a kept wait ends
  logic [TRACKER_MAX-1:0][LINE_ADDR_W-1:0] ended_line_q;
  logic [TRACKER_MAX-1:0][  NODE_ID_W-1:0] ended_source_q;
  logic [    Victims-1:0][LINE_ADDR_W-1:0] ended_victim_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_line_q        <= '0;
      ended_source_q      <= '0;
      ended_victim_line_q <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (expire_kept[entry] != '0) begin
          ended_line_q[entry]   <= entry_line[entry];
          ended_source_q[entry] <= entry_source[entry];
        end
      end
      for (int victim = 0; victim < Victims; victim++) begin
        if (expire_kept[TRACKER_MAX+victim][RN_WAIT_SNOOP]) begin
          ended_victim_line_q[victim] <= victim_line[victim];
        end
      end
    end
  end

  // The report reads the copy of its owner, which stays put while the report waits
  logic               out_victim;
  logic [VictimW-1:0] out_victim_index;

  assign out_victim = (out_entry_q >= OwnerW'(TRACKER_MAX));
  assign out_victim_index = out_entry_q[VictimW-1:0];
  assign timeout_source = out_victim ? '0 : ended_source_q[out_entry_q[ENTRY_W-1:0]];
  assign timeout_line = !out_victim ? ended_line_q[out_entry_q[ENTRY_W-1:0]] :
      (32'(out_victim_index) < Victims) ? ended_victim_line_q[out_victim_index] : '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); waits_known :
  assert property (!$isunknown(
      {
        sn_wait_start,
        sn_wait_stop,
        rn_wait_start,
        rn_wait_stop,
        victim_wait_start,
        victim_wait_stop
      }
  ))
  else $error("jun_ras_wdog: wait start or stop unknown");

  no_abort_when_off :
  assert property (!enable_q |-> sn_wait_abort == '0)
  else $error("jun_ras_wdog: SN wait ended while the watchdog is off");

  no_rn_end_when_off :
  assert property (!$past(enable_q) |-> rn_expire == '0)
  else $error("jun_ras_wdog: RN wait ended while the watchdog is off");

  aborts_on_ticks :
  assert property (sn_wait_abort != '0 |-> tick_q)
  else $error("jun_ras_wdog: abort outside a tick");

  // The stage delays the whole RN timer input, so an RN wait ends one cycle after a tick.
  rn_ends_after_ticks :
  assert property (rn_expire != '0 |-> $past(tick_q))
  else $error("jun_ras_wdog: RN wait ended other than one cycle after a tick");

  timeout_held :
  assert property (timeout_valid && !timeout_ready |=> timeout_valid && $stable(
      {timeout_owner, timeout_wait, timeout_line, timeout_source}
  ))
  else $error("jun_ras_wdog: timeout report changed before it was taken");

  timeout_owner_exists :
  assert property (timeout_valid |-> 32'(timeout_owner) < Entries || (32'(timeout_owner) >=
                   TRACKER_MAX && 32'(timeout_owner) < TRACKER_MAX + Victims))
  else
    $error(
        "jun_ras_wdog: timeout of owner %0d beyond the tracker and victim buffer", timeout_owner
    );

  victim_waits_for_snoops :
  assert property (timeout_valid && 32'(timeout_owner) >= TRACKER_MAX |->
                   timeout_wait == WaitW'(RN_WAIT_SNOOP))
  else
    $error(
        "jun_ras_wdog: back-invalidation %0d timed out on wait %0d", timeout_owner, timeout_wait
    );

  if (Entries < TRACKER_MAX) begin : gen_unused_check
    unused_entries_quiet :
    assert property (rn_wait_start[TRACKER_MAX-1:Entries] == '0)
    else $error("jun_ras_wdog: RN wait started on an entry beyond the tracker");
  end

  // Line and requester of each wait as it began, carried to its report
  logic [LINE_ADDR_W-1:0] began_line          [Owners][RN_WAITS];
  logic [  NODE_ID_W-1:0] began_source        [Owners][RN_WAITS];
  logic [LINE_ADDR_W-1:0] expected_line       [Owners][RN_WAITS];
  logic [  NODE_ID_W-1:0] expected_source     [Owners][RN_WAITS];
  logic [LINE_ADDR_W-1:0] expected_out_line;
  logic [  NODE_ID_W-1:0] expected_out_source;

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < Entries; entry++) begin
      for (int kind = 0; kind < RN_WAITS; kind++) begin
        if (wait_start[entry][kind]) begin
          began_line[entry][kind]   <= entry_line[entry];
          began_source[entry][kind] <= entry_source[entry];
        end
      end
    end
    for (int victim = 0; victim < Victims; victim++) begin
      if (wait_start[TRACKER_MAX+victim][RN_WAIT_SNOOP]) begin
        began_line[TRACKER_MAX+victim][RN_WAIT_SNOOP]   <= victim_line[victim];
        began_source[TRACKER_MAX+victim][RN_WAIT_SNOOP] <= '0;
      end
    end
    for (int owner = 0; owner < Owners; owner++) begin
      for (int kind = 0; kind < RN_WAITS; kind++) begin
        if (expire_kept[owner][kind]) begin
          expected_line[owner][kind]   <= began_line[owner][kind];
          expected_source[owner][kind] <= began_source[owner][kind];
        end
      end
    end
    if (out_free && pick_valid_q && wait_found) begin
      expected_out_line   <= expected_line[pick_entry_q][wait_index];
      expected_out_source <= expected_source[pick_entry_q][wait_index];
    end
  end

  report_names_ended_wait :
  assert property (timeout_valid |-> timeout_line == expected_out_line && (32'(timeout_owner) >=
                   TRACKER_MAX || timeout_source == expected_out_source))
  else
    $error(
        "jun_ras_wdog: owner %0d reports %h from %0d, its wait began for %h from %0d",
        $sampled(
            timeout_owner
        ),
        $sampled(
            timeout_line
        ),
        $sampled(
            timeout_source
        ),
        $sampled(
            expected_out_line
        ),
        $sampled(
            expected_out_source
        )
    );

  dropped_only_when_released :
  assert property (owner_dropped == (owner_dropped & released_q))
  else $error("jun_ras_wdog: ended wait dropped on an owner that was not released");

  pick_within_owners :
  assert property (pick_valid_q |-> 32'(pick_entry_q) < Entries || (32'(pick_entry_q) >=
                   TRACKER_MAX && 32'(pick_entry_q) < TRACKER_MAX + Victims))
  else $error("jun_ras_wdog: picked owner %0d beyond the tracker and victim buffer", pick_entry_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
