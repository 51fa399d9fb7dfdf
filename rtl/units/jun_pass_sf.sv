// SF update of a pass: the new way value, its write and the replay of a full set.
module jun_pass_sf
  import jun_pkg::*;
#(
    parameter type sf_way_t = jun_pkg::sf_way_t,
    parameter type sf_lookup_t = jun_pkg::sf_lookup_t
) (
    input logic clk,
    input logic rst_n,

    // Pass and its lookup. The ECC flags of the lookup are reported by the SF itself.
    input logic                         read,         // request pass of a snoopable line
    // verilator lint_off UNUSEDSIGNAL
    input sf_lookup_t                   lookup,
    // verilator lint_on UNUSEDSIGNAL
    input logic                         victim_full,
    input sf_action_e                   action,
    input logic       [    RN_ID_W-1:0] requester,
    input logic       [LINE_ADDR_W-1:0] line_addr,

    // New way value
    output logic    write,
    output logic    allocate,
    output logic    replay,
    output sf_way_t entry
);

  logic              hit;
  logic              owner_self;
  logic [RN_MAX-1:0] requester_bit;

  assign hit = lookup.hit;
  assign owner_self = hit && lookup.entry.owner_valid && lookup.entry.owner == requester;
  assign requester_bit = RN_MAX'(1) << requester;

  // A new owner on a miss takes the victim way. An occupied victim moves to the victim
  // buffer, and a pass that finds every way held or the buffer full replays.
  assign allocate = read && action == SF_OWNER && !hit;
  assign replay = allocate && (!lookup.victim_valid || (lookup.victim.valid && victim_full));

  always_comb begin
    entry           = lookup.entry;
    write           = 1'b0;
    entry.valid     = 1'b1;
    entry.line_addr = line_addr;
    unique case (action)
      SF_OWNER: begin
        write             = 1'b1;
        entry.presence    = requester_bit;
        entry.owner_valid = 1'b1;
        entry.owner       = requester;
      end
      SF_ADD: begin
        write             = hit;
        entry.presence    = lookup.entry.presence | requester_bit;
        entry.owner_valid = 1'b0;
        entry.owner       = '0;
      end
      SF_REMOVE_SELF: begin
        write          = hit && lookup.entry.presence[requester];
        entry.presence = lookup.entry.presence & ~requester_bit;
        if (owner_self) begin
          entry.owner_valid = 1'b0;
          entry.owner       = '0;
        end
        if (entry.presence == '0) entry = '0;
      end
      SF_REMOVE_ENTRY: begin
        write = hit;
        entry = '0;
      end
      default: write = 1'b0;
    endcase
    write = write && read;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_owner_alone :
  assert property (write && entry.valid && entry.owner_valid
                   |-> entry.presence == RN_MAX'(1) << entry.owner)
  else $error("jun_pass_sf: owner %0d written with presence %b", entry.owner, entry.presence);

  a_allocate_only_on_miss :
  assert property (allocate |-> !hit && action == SF_OWNER)
  else $error("jun_pass_sf: allocation of line %h on a hit", line_addr);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
