// MMU response path and W path checkers

module clb_mmu_resp_sva
  import clb_mmu_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int ID_W = 8,
  parameter int NUM_ERR = 16,
  localparam int NUM_ID = 1 << ID_W
) (
  input logic              i_clk,
  input logic              i_rst_n,
  input logic              i_m_bvalid,
  input logic              o_m_bready,
  input logic [ID_W-1:0]   i_m_bid,
  input logic [RESP_W-1:0] i_m_bresp,
  input logic              i_m_rvalid,
  input logic              o_m_rready,
  input logic [ID_W-1:0]   i_m_rid,
  input logic [DATA_W-1:0] i_m_rdata,
  input logic [RESP_W-1:0] i_m_rresp,
  input logic              i_m_rlast,
  input logic              o_bvalid,
  input logic              i_bready,
  input logic [ID_W-1:0]   o_bid,
  input logic [RESP_W-1:0] o_bresp,
  input logic              o_rvalid,
  input logic              i_rready,
  input logic [ID_W-1:0]   o_rid,
  input logic [DATA_W-1:0] o_rdata,
  input logic [RESP_W-1:0] o_rresp,
  input logic              o_rlast,
  input logic              i_rerr_valid,
  input logic              o_rerr_ready,
  input logic [ID_W-1:0]   i_rerr_id,
  input logic [LEN_W-1:0]  i_rerr_len,
  input logic              i_werr_valid,
  input logic              o_werr_ready,
  input logic [ID_W-1:0]   i_werr_id,
  input logic              i_drop_done,
  input logic              o_ar_done_valid,
  input logic [ID_W-1:0]   o_ar_done_id,
  input logic              o_aw_done_valid,
  input logic [ID_W-1:0]   o_aw_done_id
);

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [RESP_W-1:0] resp;
  } b_item_t;

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [DATA_W-1:0] data;
    logic [RESP_W-1:0] resp;
    logic              last;
  } r_item_t;

  typedef struct {
    logic [ID_W-1:0]  id;
    logic [LEN_W-1:0] len;
  } r_err_t;

  // Responses in the unit, per ID and in arrival order
  int               dn_b_pend[NUM_ID];
  int               loc_b_pend[NUM_ID];
  int               dn_r_pend[NUM_ID];
  int               loc_r_pend[NUM_ID];
  logic             dn_r_open[NUM_ID];
  b_item_t          dn_b_q[$];
  logic [ID_W-1:0]  loc_b_q[$];
  r_item_t          dn_r_q[$];
  r_err_t           loc_r_q[$];
  int               loc_r_beat;
  int               drops_ahead;

  // Cycles in a row that a response waits while the upstream is ready
  int               m_b_stall;
  int               m_r_stall;
  int               loc_b_stall;
  int               loc_r_stall;

  // Faults found in the last cycle
  logic b_unknown_r;
  logic b_local_bad_r;
  logic b_early_r;
  logic b_down_bad_r;
  logic b_mixed_r;
  logic r_unknown_r;
  logic r_local_bad_r;
  logic r_down_bad_r;
  logic r_mixed_r;
  logic drop_early_r;

  logic dn_b_take;
  logic dn_r_take;
  logic up_b_take;
  logic up_r_take;
  logic werr_take;
  logic rerr_take;

  assign dn_b_take = i_m_bvalid && o_m_bready;
  assign dn_r_take = i_m_rvalid && o_m_rready;
  assign up_b_take = o_bvalid && i_bready;
  assign up_r_take = o_rvalid && i_rready;
  assign werr_take = i_werr_valid && o_werr_ready;
  assign rerr_take = i_rerr_valid && o_rerr_ready;

  // Check each upstream response against the oldest response of its kind, then update
  always_ff @(posedge i_clk) begin
    logic b_local;
    logic r_local;

    b_unknown_r   <= 1'b0;
    b_local_bad_r <= 1'b0;
    b_early_r     <= 1'b0;
    b_down_bad_r  <= 1'b0;
    b_mixed_r     <= 1'b0;
    r_unknown_r   <= 1'b0;
    r_local_bad_r <= 1'b0;
    r_down_bad_r  <= 1'b0;
    r_mixed_r     <= 1'b0;
    drop_early_r  <= 1'b0;

    if (!i_rst_n) begin
      for (int x = 0; x < NUM_ID; x++) begin
        dn_b_pend[x]  = 0;
        loc_b_pend[x] = 0;
        dn_r_pend[x]  = 0;
        loc_r_pend[x] = 0;
        dn_r_open[x]  = 1'b0;
      end
      dn_b_q.delete();
      loc_b_q.delete();
      dn_r_q.delete();
      loc_r_q.delete();
      loc_r_beat  = 0;
      drops_ahead = 0;
      m_b_stall   = 0;
      m_r_stall   = 0;
      loc_b_stall = 0;
      loc_r_stall = 0;
    end else begin
      // Count the waits
      m_b_stall   = (i_bready && i_m_bvalid && !o_m_bready) ? m_b_stall + 1 : 0;
      m_r_stall   = (i_rready && i_m_rvalid && !o_m_rready) ? m_r_stall + 1 : 0;
      loc_b_stall = (i_bready && (loc_b_q.size() != 0) && (drops_ahead != 0)
                     && !(up_b_take && (loc_b_pend[o_bid] != 0))) ? loc_b_stall + 1 : 0;
      loc_r_stall = (i_rready && (loc_r_q.size() != 0) && !(up_r_take && (loc_r_pend[o_rid] != 0)))
                    ? loc_r_stall + 1 : 0;

      // Upstream B
      b_local = (loc_b_pend[o_bid] != 0);
      if (o_bvalid) begin
        if ((loc_b_pend[o_bid] == 0) && (dn_b_pend[o_bid] == 0)) begin
          b_unknown_r <= 1'b1;
        end else if (b_local) begin
          if ((loc_b_q.size() == 0) || (o_bid != loc_b_q[0]) || (o_bresp != RESP_SLVERR)) b_local_bad_r <= 1'b1;
          if (drops_ahead == 0) b_early_r <= 1'b1;
        end else if ((dn_b_q.size() == 0) || (o_bid != dn_b_q[0].id) || (o_bresp != dn_b_q[0].resp)) begin
          b_down_bad_r <= 1'b1;
        end
      end

      // Upstream R
      r_local = (loc_r_pend[o_rid] != 0);
      if (o_rvalid) begin
        if ((loc_r_pend[o_rid] == 0) && (dn_r_pend[o_rid] == 0)) begin
          r_unknown_r <= 1'b1;
        end else if (r_local) begin
          if ((loc_r_q.size() == 0) || (o_rid != loc_r_q[0].id) || (o_rresp != RESP_SLVERR) || (o_rdata != '0)
              || (o_rlast != (loc_r_beat == int'(loc_r_q[0].len)))) begin
            r_local_bad_r <= 1'b1;
          end
        end else if ((dn_r_q.size() == 0) || (o_rid != dn_r_q[0].id) || (o_rdata != dn_r_q[0].data)
                     || (o_rresp != dn_r_q[0].resp) || (o_rlast != dn_r_q[0].last)) begin
          r_down_bad_r <= 1'b1;
        end
      end

      // Downstream and local responses of one ID never meet, and a dropped WLAST follows its error
      if (i_m_bvalid && ((loc_b_pend[i_m_bid] != 0) || (i_werr_valid && (i_werr_id == i_m_bid)))) b_mixed_r <= 1'b1;
      if (i_werr_valid && (dn_b_pend[i_werr_id] != 0)) b_mixed_r <= 1'b1;
      if (i_m_rvalid && ((loc_r_pend[i_m_rid] != 0) || (i_rerr_valid && (i_rerr_id == i_m_rid)))) r_mixed_r <= 1'b1;
      if (i_rerr_valid && ((dn_r_pend[i_rerr_id] != 0) || dn_r_open[i_rerr_id])) r_mixed_r <= 1'b1;
      if (i_drop_done && (drops_ahead >= loc_b_q.size())) drop_early_r <= 1'b1;

      // Take the upstream responses out
      if (up_b_take) begin
        if (b_local) begin
          loc_b_pend[o_bid]--;
          if (loc_b_q.size() != 0) void'(loc_b_q.pop_front());
          drops_ahead--;
        end else begin
          dn_b_pend[o_bid]--;
          if (dn_b_q.size() != 0) void'(dn_b_q.pop_front());
        end
      end
      if (up_r_take) begin
        if (r_local) begin
          if (o_rlast) begin
            loc_r_pend[o_rid]--;
            if (loc_r_q.size() != 0) void'(loc_r_q.pop_front());
            loc_r_beat = 0;
          end else begin
            loc_r_beat++;
          end
        end else begin
          dn_r_pend[o_rid]--;
          if (dn_r_q.size() != 0) void'(dn_r_q.pop_front());
        end
      end

      // Put the new ones in
      if (dn_b_take) begin
        dn_b_pend[i_m_bid]++;
        dn_b_q.push_back('{id: i_m_bid, resp: i_m_bresp});
      end
      if (werr_take) begin
        loc_b_pend[i_werr_id]++;
        loc_b_q.push_back(i_werr_id);
      end
      if (i_drop_done) drops_ahead++;
      if (dn_r_take) begin
        dn_r_pend[i_m_rid]++;
        dn_r_open[i_m_rid] = !i_m_rlast;
        dn_r_q.push_back('{id: i_m_rid, data: i_m_rdata, resp: i_m_rresp, last: i_m_rlast});
      end
      if (rerr_take) begin
        loc_r_pend[i_rerr_id]++;
        loc_r_q.push_back('{id: i_rerr_id, len: i_rerr_len});
      end
    end
  end

  // verilog_format: off
  b_known_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !b_unknown_r)
    else $error("upstream B on an ID with no response in the unit");
  b_local_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !b_local_bad_r)
    else $error("local B is not SLVERR for the oldest write error");
  b_after_drop_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !b_early_r)
    else $error("local B ahead of the dropped WLAST of its burst");
  b_down_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !b_down_bad_r)
    else $error("upstream B differs from the oldest downstream B");
  aw_done_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_aw_done_valid == up_b_take) && (!o_aw_done_valid || (o_aw_done_id == o_bid)))
    else $error("write done event apart from its upstream B");
  r_known_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !r_unknown_r)
    else $error("upstream R on an ID with no response in the unit");
  r_local_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !r_local_bad_r)
    else $error("local R beat is not a zero SLVERR beat of the oldest read error, with RLAST on its last");
  r_down_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !r_down_bad_r)
    else $error("upstream R differs from the oldest downstream R");
  ar_done_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ar_done_valid == (up_r_take && o_rlast)) && (!o_ar_done_valid || (o_ar_done_id == o_rid)))
    else $error("read done event apart from its last upstream R");

  // Progress while the upstream is ready
  m_b_stall_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) m_b_stall <= 2)
    else $error("downstream B waits more than 2 cycles with BREADY high");
  m_r_stall_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) m_r_stall <= 2)
    else $error("downstream R waits more than 2 cycles with RREADY high");
  loc_b_stall_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) loc_b_stall <= 3)
    else $error("local B with its WLAST dropped waits more than 3 cycles with BREADY high");
  loc_r_stall_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) loc_r_stall <= 3)
    else $error("local R beat waits more than 3 cycles with RREADY high");

  // Neighbour behaviour that the proof takes as given
  b_apart_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !b_mixed_r)
    else $error("downstream B and write error of one ID in the unit together");
  r_apart_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !r_mixed_r)
    else $error("downstream R and read error of one ID in the unit together");
  drop_order_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !drop_early_r)
    else $error("dropped WLAST ahead of the hand-over of its write error");
  // verilog_format: on

endmodule

module clb_mmu_wdat_sva #(
  parameter int DATA_W = 256,
  parameter int NUM_DEC = 16,
  localparam int STRB_W = DATA_W / 8
) (
  input logic              i_clk,
  input logic              i_rst_n,
  input logic              i_wvalid,
  input logic              o_wready,
  input logic [DATA_W-1:0] i_wdata,
  input logic [STRB_W-1:0] i_wstrb,
  input logic              i_wlast,
  input logic              o_m_wvalid,
  input logic              i_m_wready,
  input logic [DATA_W-1:0] o_m_wdata,
  input logic [STRB_W-1:0] o_m_wstrb,
  input logic              o_m_wlast,
  input logic              i_dec_valid,
  input logic              i_dec_drop,
  input logic              o_dec_ready,
  input logic              o_drop_done
);

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } beat_t;

  logic   dec_q[$];
  beat_t  fwd_q[$];
  logic   early_r;
  logic   m_w_bad_r;
  logic   drop_last_r;
  logic   stall_r;
  logic   drop_stall_r;
  logic   m_ready_last_r;

  // Pair each taken beat with the oldest decision, then compare the downstream beat
  always_ff @(posedge i_clk) begin
    early_r        <= 1'b0;
    m_w_bad_r      <= 1'b0;
    stall_r        <= 1'b0;
    drop_stall_r   <= 1'b0;
    m_ready_last_r <= i_rst_n && i_m_wready;
    if (!i_rst_n) begin
      dec_q.delete();
      fwd_q.delete();
      drop_last_r <= 1'b0;
    end else begin
      drop_last_r <= 1'b0;
      if (i_wvalid && !o_wready && (dec_q.size() != 0)) begin
        if (dec_q[0]) drop_stall_r <= 1'b1;
        if (m_ready_last_r && i_m_wready) stall_r <= 1'b1;
      end
      if (o_m_wvalid && ((fwd_q.size() == 0) || (o_m_wdata != fwd_q[0].data) || (o_m_wstrb != fwd_q[0].strb)
                         || (o_m_wlast != fwd_q[0].last))) begin
        m_w_bad_r <= 1'b1;
      end
      if (o_m_wvalid && i_m_wready && (fwd_q.size() != 0)) void'(fwd_q.pop_front());

      if (i_wvalid && o_wready) begin
        if (dec_q.size() == 0) begin
          early_r <= 1'b1;
        end else begin
          if (!dec_q[0]) begin
            fwd_q.push_back('{data: i_wdata, strb: i_wstrb, last: i_wlast});
          end else if (i_wlast) begin
            drop_last_r <= 1'b1;
          end
          if (i_wlast) void'(dec_q.pop_front());
        end
      end
      if (i_dec_valid && o_dec_ready) dec_q.push_back(i_dec_drop);
    end
  end

  // verilog_format: off
  w_behind_dec_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !early_r)
    else $error("W beat taken ahead of its decision");
  m_w_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !m_w_bad_r)
    else $error("downstream W beat differs from the oldest forwarded beat");
  drop_rate_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !drop_stall_r)
    else $error("beat of a dropped burst not taken at once");
  w_rate_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !stall_r)
    else $error("beat behind its decision waits while the downstream was ready two cycles in a row");
  drop_done_once_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drop_done == drop_last_r)
    else $error("drop done apart from the WLAST of a dropped burst");
  // verilog_format: on

endmodule

// Bind to the RTL only, because a gate-level netlist has no units to reach into
`ifndef CLB_NETLIST
bind clb_mmu_resp clb_mmu_resp_sva #(
  .DATA_W (DATA_W),
  .ID_W   (ID_W),
  .NUM_ERR(NUM_ERR)
) u_resp_sva (.*);

bind clb_mmu_wdat clb_mmu_wdat_sva #(
  .DATA_W (DATA_W),
  .NUM_DEC(NUM_DEC)
) u_wdat_sva (.*);
`endif
