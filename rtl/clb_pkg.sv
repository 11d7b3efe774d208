// Bridge types and fixed widths

package clb_pkg;

  // Address and line geometry
  localparam int ADDR_W = 40;
  localparam int LINE_BYTES = 64;
  localparam int LINE_OFS_W = 6;
  localparam int LINE_ADDR_W = ADDR_W - LINE_OFS_W;
  localparam int LINE_W = 8 * LINE_BYTES;
  localparam int LINE_STRB_W = LINE_BYTES;

  // AXI fields
  localparam int ID_W = 8;
  localparam int LEN_W = 8;
  localparam int SIZE_W = 3;
  localparam int BURST_W = 2;
  localparam int PROT_W = 3;
  localparam int RESP_W = 2;
  localparam int USER_W = 6;

  // AxUSER carries the master number above the tag
  localparam int TAG_W = 3;
  localparam int MASTER_W = 3;
  localparam int NUM_MASTERS = 1 << MASTER_W;

  // Beats of one burst inside one line, 1 to 64
  localparam int BEATS_W = 7;

  // AW sequence numbers, compared modulo 2**AW_SEQ_W
  localparam int AW_SEQ_W = 8;

  // B table index, wide enough for the large build
  localparam int BT_IDX_W = 6;

  // APB
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  typedef enum logic [BURST_W-1:0] {
    BURST_FIXED = 2'd0,
    BURST_INCR  = 2'd1,
    BURST_WRAP  = 2'd2
  } axi_burst_e;

  typedef enum logic [RESP_W-1:0] {
    RESP_OKAY   = 2'd0,
    RESP_EXOKAY = 2'd1,
    RESP_SLVERR = 2'd2,
    RESP_DECERR = 2'd3
  } axi_resp_e;

  // One line of one burst, as it leaves a splitter
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_OFS_W-1:0]  offset;
    logic [BEATS_W-1:0]     beats;
    logic [LEN_W-1:0]       len;
    logic [SIZE_W-1:0]      size;
    axi_burst_e             burst;
    logic [ID_W-1:0]        id;
    logic [MASTER_W-1:0]    master;
    logic [TAG_W-1:0]       tag;
    logic [PROT_W-1:0]      prot;
    logic                   last;
    logic [AW_SEQ_W-1:0]    aw_seq;
    logic [BT_IDX_W-1:0]    bt_idx;
  } line_desc_t;

  // Beat walks work within a 4 KB page, and a WRAP burst has at most 16 beats
  localparam int PAGE_OFS_W = 12;
  localparam int WRAP_LEN_W = 4;

  // Address of the next beat of a burst
  function automatic logic [PAGE_OFS_W-1:0] next_beat_addr(
    input logic [PAGE_OFS_W-1:0] addr, input logic [SIZE_W-1:0] size, input logic [WRAP_LEN_W-1:0] wrap_len,
    input axi_burst_e burst);
    logic [PAGE_OFS_W-1:0] size_mask;
    logic [PAGE_OFS_W-1:0] aligned;
    logic [PAGE_OFS_W-1:0] incr;
    logic [PAGE_OFS_W-1:0] wrap_mask;
    size_mask = (PAGE_OFS_W'(1) << size) - PAGE_OFS_W'(1);
    aligned   = addr & ~size_mask;
    incr      = aligned + (PAGE_OFS_W'(1) << size);
    wrap_mask = (PAGE_OFS_W'(wrap_len) << size) | size_mask;
    case (burst)
      BURST_FIXED: return addr;
      BURST_WRAP:  return (aligned & ~wrap_mask) | (incr & wrap_mask);
      default:     return incr;
    endcase
  endfunction

  // True when sequence number a was taken before b
  function automatic logic seq_older(input logic [AW_SEQ_W-1:0] a, input logic [AW_SEQ_W-1:0] b);
    logic [AW_SEQ_W-1:0] diff;
    diff = b - a;
    return (diff != '0) && !diff[AW_SEQ_W-1];
  endfunction

endpackage
