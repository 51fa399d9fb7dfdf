// Byte precedence, source poison and line marks of the data buffer, ahead of the bank queues.
module jun_dbuf_merge
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    parameter type write_t = dbuf_write_t,
    parameter int unsigned WRITERS = 3,
    parameter int unsigned READERS = 3,
    parameter int unsigned SLC_PORT = 2,  // writer whose FILL bytes are SLC data
    parameter int unsigned DOWN_READER = 1,  // reader of lines written down to memory
    localparam int unsigned Lines = DBUF_LINES_MAX,
    localparam int unsigned TagWidth = TAG_GRANULES * TAG_W,
    localparam int unsigned BankWidth = $clog2(2 * BEATS_PER_LINE)
) (
    input logic clk,
    input logic rst_n,

    input logic   [WRITERS-1:0] write_valid,
    input write_t               write_beat [WRITERS],

    input logic                     line_clear_valid,
    input logic [  DBUF_LINE_W-1:0] line_clear_line,
    input logic [SF_VICTIM_MAX-1:0] victim_clear,
    input logic [    EVICT_MAX-1:0] evict_clear,

    input logic                   parity_poison,
    input logic                   poison_line_valid,
    input logic [DBUF_LINE_W-1:0] poison_line,
    input logic                   merge_poison_valid,
    input logic [DBUF_LINE_W-1:0] merge_poison_line,

    // Merge stage, for the error reports and the writer backpressure
    output logic   [WRITERS-1:0]                     in_valid,
    output write_t                                   in_write        [WRITERS],
    output logic   [WRITERS-1:0][WORDS_PER_BEAT-1:0] parity_bad_words,

    // Bank queue pushes
    output logic [WRITERS-1:0]                  push_valid,
    output logic [WRITERS-1:0][  BankWidth-1:0] push_bank,
    output logic [WRITERS-1:0][DBUF_LINE_W-1:0] push_line,
    output logic [WRITERS-1:0][       BE_W-1:0] push_take,
    output logic [WRITERS-1:0][       BE_W-1:0] push_keep,
    output logic [WRITERS-1:0][     DATA_W-1:0] push_data,

    // Reader view of each line, taken in the cycle the read is taken
    input  logic [READERS-1:0][   DBUF_LINE_W-1:0]                     lookup_line,
    output logic [READERS-1:0][BEATS_PER_LINE-1:0][          BE_W-1:0] lookup_present,
    output logic [READERS-1:0][BEATS_PER_LINE-1:0][WORDS_PER_BEAT-1:0] lookup_poison,
    output logic [READERS-1:0]                                         lookup_marked,

    // Memory bytes and requester tags of the line the down reader asks for
    output logic [BEATS_PER_LINE-1:0][        BE_W-1:0] down_memory,
    output logic [BEATS_PER_LINE-1:0][    TagWidth-1:0] down_tag,
    output logic [BEATS_PER_LINE-1:0][TAG_GRANULES-1:0] down_tag_update,

    output logic [Lines-1:0] full,
    output logic [Lines-1:0] poisoned
);

  localparam int unsigned WordBytes = WORD_W / 8;

  // Byte rank: empty, then sources in rising precedence. Dropped data ranks as empty and takes no
  // byte.
  typedef enum logic [1:0] {
    RANK_EMPTY = 2'd0,
    RANK_FILL  = 2'd1,
    RANK_SNOOP = 2'd2,
    RANK_OWN   = 2'd3
  } rank_e;

  typedef logic [BE_W-1:0][1:0] beat_rank_t;

  function automatic logic line_exists(input int unsigned line);
    return (line < CFG.tracker_depth) ||
        ((line >= DBUF_SF_VICTIM_BASE) && (line < DBUF_SF_VICTIM_BASE + CFG.sf_victim_depth)) ||
        ((line >= DBUF_EVICT_BASE) && (line < DBUF_EVICT_BASE + CFG.evict_depth));
  endfunction

  function automatic rank_e rank_of(input dbuf_src_e source);
    case (source)
      DBUF_SRC_OWN:   return RANK_OWN;
      DBUF_SRC_SNOOP: return RANK_SNOOP;
      DBUF_SRC_DROP:  return RANK_EMPTY;
      default:        return RANK_FILL;
    endcase
  endfunction

  function automatic logic [BE_W-1:0] present_of(input beat_rank_t rank);
    logic [BE_W-1:0] present;
    for (int lane = 0; lane < BE_W; lane++) begin
      present[lane] = (rank[lane] != RANK_EMPTY);
    end
    return present;
  endfunction

  // FILL bytes are memory data unless the SLC port has filled the beat since the clear. A fill
  // beat enables every byte, so a beat never holds FILL bytes of both kinds.
  function automatic logic [BE_W-1:0] memory_of(input beat_rank_t rank, input logic slc_filled);
    logic [BE_W-1:0] memory;
    for (int lane = 0; lane < BE_W; lane++) begin
      memory[lane] = (rank[lane] == RANK_FILL) && !slc_filled;
    end
    return memory;
  endfunction

  // LINE CLEARS
  logic [Lines-1:0] clear_lines;

  always_comb begin
    clear_lines = '0;
    for (int line = 0; line < TRACKER_MAX; line++) begin
      clear_lines[line] = line_clear_valid && (line_clear_line == DBUF_LINE_W'(line));
    end
    for (int k = 0; k < SF_VICTIM_MAX; k++) begin
      clear_lines[DBUF_SF_VICTIM_BASE+k] = victim_clear[k] ||
          (line_clear_valid && (line_clear_line == DBUF_LINE_W'(DBUF_SF_VICTIM_BASE + k)));
    end
    for (int k = 0; k < EVICT_MAX; k++) begin
      clear_lines[DBUF_EVICT_BASE+k] = evict_clear[k] ||
          (line_clear_valid && (line_clear_line == DBUF_LINE_W'(DBUF_EVICT_BASE + k)));
    end
  end

  // INPUT REGISTERS
  // The line and beat each port writes, whether that line is cleared in the same cycle, and the
  // earlier ports that write the same beat are decoded as the beat is registered, so the merge
  // and the state updates select by flops.
  logic [WRITERS-1:0] in_valid_q;
  write_t in_write_q[WRITERS];
  logic [Lines-1:0] clear_q;
  logic [WRITERS-1:0][Lines-1:0][BEATS_PER_LINE-1:0] target_q;
  logic [WRITERS-1:0] clear_hit_q;
  logic [WRITERS-1:0][WRITERS-1:0] same_beat_q;  // earlier port, same beat

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q  <= '0;
      clear_q     <= '0;
      target_q    <= '0;
      clear_hit_q <= '0;
      same_beat_q <= '0;
    end else begin
      in_valid_q <= write_valid;
      clear_q    <= clear_lines;
      for (int port = 0; port < WRITERS; port++) begin
        clear_hit_q[port] <= write_valid[port] &&
            (write_beat[port].line < DBUF_LINE_W'(Lines)) && clear_lines[write_beat[port].line];
        for (int line = 0; line < Lines; line++) begin
          for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
            target_q[port][line][beat] <= write_valid[port] &&
                (write_beat[port].line == DBUF_LINE_W'(line)) && (write_beat[port].beat == 1'(beat));
          end
        end
        for (int earlier = 0; earlier < WRITERS; earlier++) begin
          same_beat_q[port][earlier] <= (earlier < port) && write_valid[earlier] &&
              write_valid[port] && (write_beat[earlier].line == write_beat[port].line) &&
              (write_beat[earlier].beat == write_beat[port].beat);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < WRITERS; port++) begin
      if (write_valid[port]) begin
        in_write_q[port] <= write_beat[port];
      end
    end
  end

  assign in_valid = in_valid_q;
  assign in_write = in_write_q;

  // PRECEDENCE STATE
  beat_rank_t [BEATS_PER_LINE-1:0]                     rank_q       [Lines];
  beat_rank_t [BEATS_PER_LINE-1:0]                     rank_next    [Lines];

  // MERGE
  // Ports are applied in index order, each against the state the ones before it left, so that
  // the queue order of a bank matches the order the take and keep masks were computed in.
  logic       [       WRITERS-1:0][          BE_W-1:0] take;
  logic       [       WRITERS-1:0][          BE_W-1:0] keep;
  logic       [       WRITERS-1:0][          BE_W-1:0] parity_bad;
  logic       [       WRITERS-1:0][WORDS_PER_BEAT-1:0] poison_in;
  logic       [       WRITERS-1:0][          BE_W-1:0] poison_after;
  rank_e      [       WRITERS-1:0]                     new_rank;
  logic       [          BE_W-1:0]                     byte_poison_q[Lines] [BEATS_PER_LINE];
  logic       [         Lines-1:0]                     abort_mark_q;
  logic       [         Lines-1:0]                     merge_mark_q;
  logic       [BEATS_PER_LINE-1:0]                     slc_filled_q [Lines];
  logic       [BEATS_PER_LINE-1:0][          BE_W-1:0] memory_bytes [Lines];

  always_comb begin
    beat_rank_t after_rank[WRITERS];
    logic [BE_W-1:0] after_poison[WRITERS];

    after_rank   = '{default: '0};
    after_poison = '{default: '0};
    for (int port = 0; port < WRITERS; port++) begin
      beat_rank_t base_rank;
      logic [BE_W-1:0] base_poison;

      // One-hot AND-OR read of the beat the port writes, zero when the port is idle
      base_rank   = '0;
      base_poison = '0;
      for (int line = 0; line < Lines; line++) begin
        for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
          if (target_q[port][line][beat]) begin
            base_rank   = base_rank | rank_q[line][beat];
            base_poison = base_poison | byte_poison_q[line][beat];
          end
        end
      end
      if (clear_hit_q[port]) begin
        base_rank   = '0;
        base_poison = '0;
      end
      for (int earlier = 0; earlier < port; earlier++) begin
        if (same_beat_q[port][earlier]) begin
          base_rank   = after_rank[earlier];
          base_poison = after_poison[earlier];
        end
      end

      new_rank[port] = rank_of(in_write_q[port].source);
      for (int lane = 0; lane < BE_W; lane++) begin
        take[port][lane] = in_valid_q[port] && in_write_q[port].byte_enable[lane] &&
            (new_rank[port] != RANK_EMPTY) && (new_rank[port] >= base_rank[lane]);
        after_rank[port][lane] = take[port][lane] ? new_rank[port] : base_rank[lane];
        parity_bad[port][lane] = in_valid_q[port] && in_write_q[port].check_parity &&
            in_write_q[port].byte_enable[lane] &&
            (in_write_q[port].parity[lane] != ^in_write_q[port].data[8*lane+:8]);
      end
      keep[port] = present_of(base_rank) & ~take[port];

      for (int word = 0; word < WORDS_PER_BEAT; word++) begin
        parity_bad_words[port][word] = |parity_bad[port][word*WordBytes+:WordBytes];
      end
      poison_in[port] = in_write_q[port].poison | (parity_poison ? parity_bad_words[port] : '0);

      // Each byte carries the poison of the word its source sent it in, so bytes that a higher
      // rank overwrites leave no poison behind.
      for (int lane = 0; lane < BE_W; lane++) begin
        after_poison[port][lane] = take[port][lane] ? poison_in[port][lane/WordBytes] :
            base_poison[lane];
      end
      poison_after[port] = after_poison[port];
    end
  end

  for (genvar line = 0; line < Lines; line++) begin : gen_line
    if (line_exists(line)) begin : gen_held
      always_comb begin
        rank_next[line] = rank_q[line];
        if (clear_q[line]) begin
          rank_next[line] = '0;
        end
        for (int port = 0; port < WRITERS; port++) begin
          for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
            if (target_q[port][line][beat]) begin
              for (int lane = 0; lane < BE_W; lane++) begin
                if (take[port][lane]) begin
                  rank_next[line][beat][lane] = new_rank[port];
                end
              end
            end
          end
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rank_q[line] <= '0;
        end else begin
          rank_q[line] <= rank_next[line];
        end
      end

      // SLC fill marks
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slc_filled_q[line] <= '0;
        end else begin
          if (clear_q[line]) slc_filled_q[line] <= '0;
          for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
            if (target_q[SLC_PORT][line][beat] && (take[SLC_PORT] != '0)) begin
              slc_filled_q[line][beat] <= 1'b1;
            end
          end
        end
      end

      for (genvar beat = 0; beat < BEATS_PER_LINE; beat++) begin : gen_beat
        assign memory_bytes[line][beat] = memory_of(rank_q[line][beat], slc_filled_q[line][beat]);
      end

      // Full counts memory bytes out, so a line that memory completes goes down partial.
      assign full[line] = &{present_of(
          rank_q[line][1]
      ) & ~memory_bytes[line][1], present_of(
          rank_q[line][0]
      ) & ~memory_bytes[line][0]};

      // Byte poison follows the rank, so the flows see it with the line's data.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          byte_poison_q[line] <= '{default: '0};
        end else begin
          if (clear_q[line]) byte_poison_q[line] <= '{default: '0};
          for (int port = 0; port < WRITERS; port++) begin
            for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
              if (target_q[port][line][beat] && (take[port] != '0)) begin
                byte_poison_q[line][beat] <= poison_after[port];
              end
            end
          end
        end
      end

      assign poisoned[line] = (byte_poison_q[line][0] != '0) || (byte_poison_q[line][1] != '0) ||
          abort_mark_q[line] || merge_mark_q[line];
    end else begin : gen_absent
      assign rank_next[line]     = '0;
      assign rank_q[line]        = '0;
      assign full[line]          = 1'b0;
      assign byte_poison_q[line] = '{default: '0};
      assign slc_filled_q[line]  = '0;
      assign memory_bytes[line]  = '0;
      assign poisoned[line]      = 1'b0;
    end
  end

  // PUSH REGISTERS
  // The merge result is registered before it enters a bank queue, to keep the rank compare off
  // the queue pointers.
  logic [WRITERS-1:0] push_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid_q <= '0;
    end else begin
      for (int port = 0; port < WRITERS; port++) begin
        push_valid_q[port] <= in_valid_q[port] && (take[port] != '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < WRITERS; port++) begin
      if (in_valid_q[port]) begin
        push_bank[port] <= {in_write_q[port].beat, in_write_q[port].line[0]};
        push_line[port] <= in_write_q[port].line;
        push_take[port] <= take[port];
        push_keep[port] <= keep[port];
        push_data[port] <= in_write_q[port].data;
      end
    end
  end

  assign push_valid = push_valid_q;

  // MARKED LINES
  // A line whose SN read was aborted, or that merges into a poisoned SLC copy, reads as poisoned in
  // every word, whatever beats it holds. The two marks are kept apart because the down reader sees
  // only the merge mark. The aborted read stands for memory bytes that never came, and the down
  // reader leaves memory bytes out.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_mark_q <= '0;
      merge_mark_q <= '0;
    end else begin
      for (int line = 0; line < Lines; line++) begin
        if (poison_line_valid && (poison_line == DBUF_LINE_W'(line))) begin
          abort_mark_q[line] <= 1'b1;
        end else if (clear_q[line]) begin
          abort_mark_q[line] <= 1'b0;
        end

        if (merge_poison_valid && (merge_poison_line == DBUF_LINE_W'(line))) begin
          merge_mark_q[line] <= 1'b1;
        end else if (clear_q[line]) begin
          merge_mark_q[line] <= 1'b0;
        end
      end
    end
  end

  // REQUESTER TAGS
  // Tracker lines keep the tags of each beat of the requester's own data, with or without
  // enabled bytes, because only that data goes down with a TagOp other than Invalid.
  logic [BEATS_PER_LINE-1:0][    TagWidth-1:0] tag_q       [TRACKER_MAX];
  logic [BEATS_PER_LINE-1:0][TAG_GRANULES-1:0] tag_update_q[TRACKER_MAX];

  always_ff @(posedge clk) begin
    for (int port = 0; port < WRITERS; port++) begin
      for (int line = 0; line < TRACKER_MAX; line++) begin
        for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
          if (target_q[port][line][beat] && (in_write_q[port].source == DBUF_SRC_OWN)) begin
            tag_q[line][beat]        <= in_write_q[port].tag;
            tag_update_q[line][beat] <= in_write_q[port].tag_update;
          end
        end
      end
    end
  end

  // READER LOOKUP
  // The down reader sees no poison of memory bytes, which it does not write, and so no mark of an
  // aborted read either. A mark raised in the cycle of the lookup counts at once.
  always_comb begin
    logic [BE_W-1:0] source_poison;
    source_poison = '0;
    for (int reader = 0; reader < READERS; reader++) begin
      lookup_present[reader] = '0;
      lookup_poison[reader]  = '0;
      lookup_marked[reader]  = merge_poison_valid && (merge_poison_line == lookup_line[reader]);
      if (reader != DOWN_READER) begin
        lookup_marked[reader] = lookup_marked[reader] ||
            (poison_line_valid && (poison_line == lookup_line[reader]));
      end
      if (lookup_line[reader] < DBUF_LINE_W'(Lines)) begin
        lookup_marked[reader] = lookup_marked[reader] || merge_mark_q[lookup_line[reader]];
        if (reader != DOWN_READER) begin
          lookup_marked[reader] = lookup_marked[reader] || abort_mark_q[lookup_line[reader]];
        end
        for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
          source_poison = byte_poison_q[lookup_line[reader]][beat];
          if (reader == DOWN_READER) begin
            source_poison &= ~memory_bytes[lookup_line[reader]][beat];
          end
          lookup_present[reader][beat] = present_of(rank_q[lookup_line[reader]][beat]);
          for (int word = 0; word < WORDS_PER_BEAT; word++) begin
            lookup_poison[reader][beat][word] = |source_poison[word*WordBytes+:WordBytes];
          end
        end
      end
    end
  end

  always_comb begin
    down_memory     = '0;
    down_tag        = '0;
    down_tag_update = '0;
    if (lookup_line[DOWN_READER] < DBUF_LINE_W'(Lines)) begin
      down_memory = memory_bytes[lookup_line[DOWN_READER]];
    end
    if (lookup_line[DOWN_READER] < DBUF_LINE_W'(TRACKER_MAX)) begin
      down_tag        = tag_q[lookup_line[DOWN_READER][ENTRY_W-1:0]];
      down_tag_update = tag_update_q[lookup_line[DOWN_READER][ENTRY_W-1:0]];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  for (genvar port = 0; port < WRITERS; port++) begin : gen_push_check
    target_matches_beat :
    assert property (in_valid_q[port] && in_write_q[port].line < DBUF_LINE_W'(Lines)
                     |-> target_q[port][in_write_q[port].line][in_write_q[port].beat])
    else $error("jun_dbuf_merge: port %0d line decode disagrees with its beat", port);

    target_one_hot :
    assert property ($onehot0(target_q[port]))
    else $error("jun_dbuf_merge: port %0d decodes more than one beat", port);

    target_idle :
    assert property (!in_valid_q[port] |-> target_q[port] == '0 && !clear_hit_q[port])
    else $error("jun_dbuf_merge: idle port %0d decodes a line", port);

    clear_hit_matches :
    assert property (in_valid_q[port] && in_write_q[port].line < DBUF_LINE_W'(Lines)
                     |-> clear_hit_q[port] == clear_q[in_write_q[port].line])
    else $error("jun_dbuf_merge: port %0d clear decode disagrees with the cleared lines", port);

    push_masks_disjoint :
    assert property (push_valid_q[port] |-> (push_take[port] & push_keep[port]) == '0)
    else $error("jun_dbuf_merge: port %0d both takes and keeps a byte", port);

    push_bank_of_line :
    assert property (push_valid_q[port] |-> push_bank[port][0] == push_line[port][0])
    else
      $error(
          "jun_dbuf_merge: port %0d pushed line %0d to bank %0d",
          port,
          push_line[port],
          push_bank[port]
      );
  end

  logic down_merge_marked;

  assign down_merge_marked =
      (merge_poison_valid && (merge_poison_line == lookup_line[DOWN_READER])) ||
      ((lookup_line[DOWN_READER] < DBUF_LINE_W'(Lines)) && merge_mark_q[lookup_line[DOWN_READER]]);

  down_reader_merge_mark_only :
  assert property (lookup_marked[DOWN_READER] |-> down_merge_marked)
  else
    $error(
        "jun_dbuf_merge: down reader sees a mark on line %0d that no merge raised",
        lookup_line[DOWN_READER]
    );
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
