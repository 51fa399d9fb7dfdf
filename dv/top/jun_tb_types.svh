// LINES AND MESSAGES

typedef struct packed {
  logic [LINE_BYTES*8-1:0] data;
  logic [LINE_BYTES-1:0] valid;  // bytes present, or byte enables
  logic [WORDS_PER_LINE-1:0] poison;
} tb_line_t;

typedef logic [LINE_ADDR_W-1:0] line_addr_t;

typedef enum int {
  CH_RXREQ,
  CH_RXRSP,
  CH_RXDAT,
  CH_TXRSP,
  CH_TXDAT,
  CH_TXSNP,
  CH_SN_TXREQ,
  CH_SN_TXDAT,
  CH_SN_RXRSP,
  CH_SN_RXDAT
} tb_channel_e;

// Tag fields of one beat
typedef struct packed {
  bit [1:0] tag_op;
  bit [7:0] tag;
  bit [1:0] tag_update;
} tb_beat_tags_t;

// Both beats of one data message, joined
typedef struct {
  dat_flit_t           header;            // beat 0 fields, data cleared
  tb_line_t            line;
  logic          [1:0] resp_err_beat[2];
  bit                  beats_disagree;    // one beat WriteDataCancel, the other not
  tb_beat_tags_t [1:0] tags;              // by beat
} tb_data_msg_t;

function automatic tb_beat_tags_t beat_tags(input dat_flit_t flit);
  return '{tag_op: flit.tag_op, tag: flit.tag, tag_update: flit.tag_update};
endfunction

// RN cache states
typedef enum int {
  RN_I,
  RN_SC,
  RN_UC,
  RN_UCE,
  RN_UD,
  RN_UDP
} rn_state_e;

// SF classification at a pass
typedef enum int {
  SF_EMPTY,
  SF_SELF,
  SF_SHARED,
  SF_OWNED,
  SF_IMPRECISE,
  SF_NOT_READ
} sf_class_e;

typedef enum int {
  SLC_ST_INVALID,
  SLC_ST_CLEAN,
  SLC_ST_DIRTY,
  SLC_ST_POISONED
} slc_model_state_e;

// Registers the model follows
typedef struct packed {
  mode_t         mode;
  alloc_policy_t alloc;
  logic [31:0]   resperr_map;
  logic [1:0]    poison_policy;
  logic [31:0]   qos_reserve;
} tb_regs_t;

localparam tb_regs_t TB_REGS_RESET = '{
    mode: MODE_RESET,
    alloc: ALLOC_RESET,
    resperr_map: RESPERR_MAP_RESET,
    poison_policy: 2'b11,
    qos_reserve: 32'h0101_0101
};

// APB offsets used by the tests
localparam logic [11:0] REG_ID = 12'h000;
localparam logic [11:0] REG_CONFIG0 = 12'h008;
localparam logic [11:0] REG_CONFIG1 = 12'h00C;
localparam logic [11:0] REG_STATUS = 12'h010;
localparam logic [11:0] REG_MODE = 12'h020;
localparam logic [11:0] REG_ALLOC = 12'h024;
localparam logic [11:0] REG_QOS_RESERVE = 12'h028;
localparam logic [11:0] REG_WDOG_TICK = 12'h030;
localparam logic [11:0] REG_WDOG_LIMIT = 12'h034;
localparam logic [11:0] REG_RESPERR_MAP = 12'h040;
localparam logic [11:0] REG_POISON_POLICY = 12'h044;
localparam logic [11:0] REG_IRQ_STATUS = 12'h054;
localparam logic [11:0] REG_CE_COUNT1 = 12'h064;
localparam logic [11:0] REG_ERR_BASE = 12'h100;
localparam logic [11:0] REG_EVT_GRANTS = 12'h220;

// Error record as read over APB
typedef struct {
  bit            overflow;
  err_type_e     err_type;
  err_severity_e severity;
  logic [51:0]   addr;
  logic [15:0]   syndrome;
  logic [6:0]    source;
} tb_err_record_t;

// LINE HELPERS

function automatic line_addr_t line_of(input logic [ADDR_W-1:0] addr);
  return addr[ADDR_W-1:LINE_OFFSET_W];
endfunction

function automatic tb_line_t zero_line();
  tb_line_t line;
  line = '0;
  line.valid = '1;
  return line;
endfunction

function automatic tb_line_t poisoned_line();
  tb_line_t line;
  line = '0;
  line.valid = '1;
  line.poison = '1;
  return line;
endfunction

// Higher-precedence bytes over lower ones. A word is poisoned when a source
// that supplied one of its final bytes was poisoned in that word.
function automatic tb_line_t merge_line(input tb_line_t lower, input tb_line_t upper);
  tb_line_t result;
  result = lower;
  result.poison = '0;
  for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
    int word;
    word = byte_index / 8;
    if (upper.valid[byte_index]) begin
      result.data[8*byte_index+:8] = upper.data[8*byte_index+:8];
      result.valid[byte_index] = 1'b1;
      if (upper.poison[word]) result.poison[word] = 1'b1;
    end else if (lower.valid[byte_index]) begin
      if (lower.poison[word]) result.poison[word] = 1'b1;
    end
  end
  return result;
endfunction

function automatic bit line_full(input tb_line_t line);
  return &line.valid;
endfunction

// Data of poisoned words is not specified, so those words are masked
function automatic bit lines_match(input tb_line_t expected, input tb_line_t actual,
                                   output string why);
  why = "";
  if (expected.poison != actual.poison) begin
    why = $sformatf("poison %02h, expected %02h", actual.poison, expected.poison);
    return 0;
  end
  for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
    if (expected.poison[byte_index/8]) continue;
    if (!expected.valid[byte_index]) continue;
    if (expected.data[8*byte_index+:8] !== actual.data[8*byte_index+:8]) begin
      why = $sformatf(
          "byte %0d is %02h, expected %02h",
          byte_index,
          actual.data[8*byte_index+:8],
          expected.data[8*byte_index+:8]
      );
      return 0;
    end
  end
  return 1;
endfunction

function automatic tb_line_t beat_to_line(input dat_flit_t flit, input tb_line_t line);
  int base;
  base = flit.beat ? 32 : 0;
  for (int byte_index = 0; byte_index < BE_W; byte_index++) begin
    line.data[8*(base+byte_index)+:8] = flit.data[8*byte_index+:8];
    line.valid[base+byte_index] = flit.byte_enable[byte_index];
  end
  for (int word = 0; word < WORDS_PER_BEAT; word++)
  line.poison[(flit.beat?WORDS_PER_BEAT : 0)+word] = flit.poison[word];
  return line;
endfunction

// Fill one beat of a data flit from a line, with correct parity
function automatic dat_flit_t line_to_beat(input dat_flit_t header, input tb_line_t line,
                                           input bit beat);
  dat_flit_t flit;
  int base;
  flit = header;
  flit.beat = beat;
  base = beat ? 32 : 0;
  for (int byte_index = 0; byte_index < BE_W; byte_index++) begin
    flit.data[8*byte_index+:8]   = line.data[8*(base+byte_index)+:8];
    flit.byte_enable[byte_index] = line.valid[base+byte_index];
  end
  for (int word = 0; word < WORDS_PER_BEAT; word++)
  flit.poison[word] = line.poison[(beat?WORDS_PER_BEAT : 0)+word];
  flit.parity = byte_parity(flit.data);
  return flit;
endfunction

// Words of a beat that hold a byte with bad parity among the enabled bytes
function automatic logic [WORDS_PER_BEAT-1:0] parity_fault_words(input dat_flit_t flit);
  logic [BE_W-1:0] expected;
  logic [WORDS_PER_BEAT-1:0] words;
  expected = byte_parity(flit.data);
  words = '0;
  for (int byte_index = 0; byte_index < BE_W; byte_index++)
  if (flit.byte_enable[byte_index] && expected[byte_index] != flit.parity[byte_index])
    words[byte_index/8] = 1'b1;
  return words;
endfunction

function automatic string resp_name(input logic [2:0] resp);
  case (resp)
    3'b000:  return "I";
    3'b001:  return "SC";
    3'b010:  return "UC";
    3'b100:  return "I_PD";
    3'b101:  return "SC_PD";
    3'b110:  return "UD_PD";
    default: return $sformatf("resp%0d", resp);
  endcase
endfunction

function automatic int resp_err_rank(input logic [1:0] value);
  case (value)
    RESP_ERR_NDERR: return 3;
    RESP_ERR_DERR:  return 2;
    default:        return 0;
  endcase
endfunction

// Worse of two RespErr values: NDERR, then DERR, then EXOKAY or OK
function automatic logic [1:0] worse_resp_err(input logic [1:0] first, input logic [1:0] second);
  return resp_err_rank(second) > resp_err_rank(first) ? second : first;
endfunction
