// Wait bound of a requester at the SLC data request port, bound into jun_wflow_down.
module jun_tb_slc_wait
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    localparam int unsigned Requesters = TRACKER_MAX + SF_VICTIM_MAX
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic [        Requesters-1:0]                slc_wants,
    input logic [        Requesters-1:0]                slc_grant,
    input logic                                         slc_take,
    input logic [       TRACKER_MAX-1:0][SLC_SET_W-1:0] entry_slc_set,
    input logic [     SF_VICTIM_MAX-1:0][SLC_SET_W-1:0] victim_set,
    input logic [CFG.slc_data_banks-1:0]                slc_bank_room
);

  localparam int unsigned Banks = CFG.slc_data_banks;

  // REQUESTER BANKS
  int unsigned bank_of[Requesters];

  always_comb begin
    for (int e = 0; e < TRACKER_MAX; e++) bank_of[e] = int'(entry_slc_set[e]) % Banks;
    for (int k = 0; k < SF_VICTIM_MAX; k++) bank_of[TRACKER_MAX+k] = int'(victim_set[k]) % Banks;
  end

  // WAITS
  // A wait runs from the first cycle a requester wants the port to the cycle its grant is
  // taken, and starts again if its bank changes. Every grant into the bank of a waiting
  // requester is recorded against it, and a second grant to one requester in one wait breaks
  // the bound.
  bit waiting[Requesters];
  int unsigned wait_bank[Requesters];
  int unsigned wait_start[Requesters];
  bit full_seen[Requesters];  // its bank showed no room during the wait
  bit broken[Requesters];  // reported once a wait
  logic [Requesters-1:0] entered[Requesters];  // requesters that entered the bank in the wait
  int unsigned passes[Requesters];
  int unsigned cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      foreach (waiting[r]) waiting[r] <= 0;
    end else begin
      int unsigned granted;
      granted = Requesters;
      if (slc_take) begin
        for (int r = 0; r < Requesters; r++) if (slc_grant[r]) granted = r;
      end
      cycle <= cycle + 1;

      for (int r = 0; r < Requesters; r++) begin
        bit          open;
        int unsigned passed;
        bit          full;
        bit          report;
        open   = waiting[r] && wait_bank[r] == bank_of[r];
        passed = open ? passes[r] : 0;
        full   = (open && full_seen[r]) || !slc_bank_room[bank_of[r]];
        report = open && broken[r];
        if (!slc_wants[r]) begin
          waiting[r] <= 0;
          continue;
        end
        if (!open) begin
          entered[r] <= '0;
          wait_start[r] <= cycle;
        end

        if (granted < Requesters && granted != r && bank_of[granted] == bank_of[r]) begin
          if (open && entered[r][granted] && !report) begin
            report = 1;
            jun_tb_pkg::bound_check_errors++;
            $error(
                "slc wait: requester %0d entered bank %0d twice while requester %0d waited (%0d cycles, %0d grants into the bank)",
                granted, bank_of[r], r, cycle - wait_start[r], passed);
          end
          entered[r][granted] <= 1;
          passed++;
        end

        if (granted == r) begin
          jun_tb_pkg::slc_waits++;
          if (full) jun_tb_pkg::slc_waits_full_bank++;
          if (passed > jun_tb_pkg::slc_wait_most_passes) jun_tb_pkg::slc_wait_most_passes = passed;
          if (open && cycle - wait_start[r] + 1 > jun_tb_pkg::slc_wait_longest)
            jun_tb_pkg::slc_wait_longest = cycle - wait_start[r] + 1;
          waiting[r] <= 0;
        end else begin
          waiting[r]   <= 1;
          wait_bank[r] <= bank_of[r];
          passes[r]    <= passed;
          full_seen[r] <= full;
          broken[r]    <= report;
        end
      end
    end
  end

  final
    $display(
        "slc wait: %0d grants, %0d after their bank showed no room, longest wait %0d cycles, most grants into the bank ahead of one requester %0d against a bound of %0d",
        jun_tb_pkg::slc_waits,
        jun_tb_pkg::slc_waits_full_bank,
        jun_tb_pkg::slc_wait_longest,
        jun_tb_pkg::slc_wait_most_passes,
        Requesters - 1
    );

endmodule
