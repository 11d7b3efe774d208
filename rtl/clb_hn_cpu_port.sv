// Home node cache port

module clb_hn_cpu_port
  import clb_pkg::*;
  import clb_link_pkg::*;
  import clb_hn_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_HT = 128,
  parameter int PORT_IDX = 0,
  localparam int STRB_W = DATA_W / 8,
  localparam int HT_W = (NUM_HT > 1) ? $clog2(NUM_HT) : 1
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,

  input  logic                 i_sweep_done,

  // TXREQ
  input  logic                 i_txreq_valid,
  input  creq_t                i_txreq,
  output logic                 o_txreq_lcrd,

  // TXDAT
  input  logic                 i_txdat_valid,
  input  cdat_t                i_txdat,
  input  logic [DATA_W-1:0]    i_txdat_data,
  input  logic [STRB_W-1:0]    i_txdat_be,
  output logic                 o_txdat_lcrd,

  // TXRSP
  input  logic                 i_txrsp_valid,
  input  crsp_t                i_txrsp,
  output logic                 o_txrsp_lcrd,

  // RXRSP
  output logic                 o_rxrsp_valid,
  output chrsp_t               o_rxrsp,
  input  logic                 i_rxrsp_lcrd,

  // RXDAT
  output logic                 o_rxdat_valid,
  output chdat_t               o_rxdat,
  output logic [DATA_W-1:0]    o_rxdat_data,
  input  logic                 i_rxdat_lcrd,

  // RXSNP
  output logic                 o_rxsnp_valid,
  output csnp_t                o_rxsnp,
  input  logic                 i_rxsnp_lcrd,

  // Request queue head
  output logic                 o_req_valid,
  output hn_req_t              o_req,
  input  logic                 i_req_pop,

  // Write and snoop data to the buffer
  output logic                 o_wdat_valid,
  input  logic                 i_wdat_ready,
  output hn_beat_t             o_wdat,
  output logic [DATA_W-1:0]    o_wdat_data,
  output logic [STRB_W-1:0]    o_wdat_be,
  input  logic [NUM_HT-1:0]    i_wdat_open,
  input  logic [NUM_HT-1:0]    i_snpdat_open,
  input  logic [NUM_HT-1:0]    i_snprsp_open,

  // CompAck
  output logic                 o_ack_valid,
  output logic [HT_IDX_W-1:0]  o_ack_htid,

  // Snoop response
  output logic                 o_snprsp_valid,
  output hn_snprsp_t           o_snprsp,

  // Flits to send
  input  logic                 i_send_rsp_valid,
  output logic                 o_send_rsp_ready,
  input  chrsp_t               i_send_rsp,
  input  logic                 i_send_dat_valid,
  output logic                 o_send_dat_ready,
  input  chdat_t               i_send_dat,
  input  logic [DATA_W-1:0]    i_send_dat_data,
  input  logic                 i_send_snp_valid,
  output logic                 o_send_snp_ready,
  input  csnp_t                i_send_snp,

  output hn_err_t              o_err
);

  localparam int REQ_W = $bits(hn_req_t);
  localparam int BEAT_W = $bits(hn_beat_t);
  localparam int WDAT_W = BEAT_W + STRB_W + DATA_W;
  localparam int REQ_CNT_W = $clog2(CPU_TXREQ_CREDITS + 1);
  localparam int DAT_CNT_W = $clog2(CPU_TXDAT_CREDITS + 1);

  // TXREQ
  logic                 req_have;
  logic                 req_known;
  logic                 req_push;
  logic                 req_drop;
  logic                 req_full;
  logic                 req_empty;
  logic [REQ_CNT_W-1:0] req_count;
  logic [1:0]           req_free;
  hn_req_t              req_in;
  logic [REQ_W-1:0]     req_head;

  // TXDAT
  logic                 dat_have;
  logic                 dat_snoop;
  logic [NUM_HT-1:0]    dat_open;
  logic [HT_W-1:0]      rsp_htid;
  logic [HT_W-1:0]      held_htid;
  logic                 held_same;
  logic                 rsp_close;
  logic                 close_now;
  logic                 close_held;
  logic                 dat_shut;
  logic                 dat_accept;
  logic [HT_IDX_W-1:0]  dat_htid;
  hn_err_kind_e         dat_err_kind;
  logic                 dat_drop;
  logic                 dat_pop;
  logic                 dat_full;
  logic                 dat_empty;
  logic [DAT_CNT_W-1:0] dat_count;
  logic [1:0]           dat_free;
  hn_beat_t             dat_beat;
  logic [WDAT_W-1:0]    dat_head;

  // TXRSP
  logic                 rsp_have;
  logic                 rsp_id_ok;
  logic                 rsp_take;
  logic                 ack_valid_r;
  logic [HT_IDX_W-1:0]  ack_htid_r;
  logic                 snprsp_valid_r;
  hn_snprsp_t           snprsp_r;

  // Outbound
  logic                 rsp_send;
  logic                 rxrsp_valid_r;
  chrsp_t               rxrsp_r;
  logic                 dat_send;
  logic                 rxdat_valid_r;
  chdat_t               rxdat_r;
  logic [DATA_W-1:0]    rxdat_data_r;
  logic                 snp_send;
  logic                 rxsnp_valid_r;
  csnp_t                rxsnp_r;

  // Errors
  hn_err_t              err_nxt;
  hn_err_t              err_r;

  // Translate the request opcode
  always_comb begin
    req_in            = '0;
    req_in.port       = cpu_port(PORT_IDX);
    req_in.txn_id     = i_txreq.txn_id;
    req_in.line       = i_txreq.line;
    req_in.tag        = i_txreq.tag;
    req_in.master     = MASTER_W'(PORT_IDX);
    req_in.non_secure = i_txreq.non_secure;
    req_known         = 1'b1;
    case (i_txreq.op)
      CREQ_READ_SHARED:    req_in.op = HOP_READ_SHARED;
      CREQ_READ_UNIQUE:    req_in.op = HOP_READ_UNIQUE;
      CREQ_CLEAN_UNIQUE:   req_in.op = HOP_CLEAN_UNIQUE;
      CREQ_WRITE_BACK:     req_in.op = HOP_WRITE_BACK;
      CREQ_EVICT:          req_in.op = HOP_EVICT;
      CREQ_READ_NO_SNOOP:  req_in.op = HOP_READ_NO_SNOOP;
      CREQ_WRITE_NO_SNOOP: req_in.op = HOP_WRITE_NO_SNOOP;
      default: begin
        req_in.op = HOP_READ_SHARED;
        req_known = 1'b0;
      end
    endcase
  end

  // Queue credited requests with a known opcode
  assign req_push = i_txreq_valid && req_have && req_known;
  assign req_drop = i_txreq_valid && req_have && !req_known;
  assign req_free = 2'(i_req_pop) + 2'(req_drop);

  clb_hn_io_credit #(
    .CREDITS (CPU_TXREQ_CREDITS),
    .MAX_FREE(2)
  ) u_txreq_credit (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_sweep_done(i_sweep_done),
    .i_arrive    (i_txreq_valid),
    .o_have      (req_have),
    .i_free      (req_free),
    .o_lcrd      (o_txreq_lcrd)
  );

  clb_fifo #(
    .WIDTH(REQ_W),
    .DEPTH(CPU_TXREQ_CREDITS)
  ) u_req_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (req_push),
    .i_data (req_in),
    .o_full (req_full),
    .i_pop  (i_req_pop),
    .o_data (req_head),
    .o_empty(req_empty),
    .o_count(req_count)
  );

  assign o_req_valid = !req_empty;
  assign o_req       = hn_req_t'(req_head);

  // Check data beats against the trackers that wait for this kind
  assign dat_snoop = (i_txdat.kind == CDAT_SNOOP);
  assign dat_open  = dat_snoop ? i_snpdat_open : i_wdat_open;

  // Refuse snoop data behind the SnpResp without data that its snoop takes. The snoop unit clears its
  // pending bit two edges after this port samples the response (snprsp_r, then pend_r), so the response
  // sampled with the flit and the one held in snprsp_r are both compared here. A sampled response is
  // the snoop's own only while the snoop is pending and no earlier response of it is held, because the
  // snoop unit takes the held one first and drops the later one as NO_WAITER.
  assign rsp_htid   = HT_W'(i_txrsp.id);
  assign held_htid  = HT_W'(snprsp_r.htid);
  assign held_same  = snprsp_valid_r && (held_htid == rsp_htid);
  assign rsp_close  = rsp_take && (i_txrsp.kind == CRSP_SNP_RESP) && !i_txrsp.data && i_snprsp_open[rsp_htid] &&
    !held_same;
  assign close_now  = rsp_close && (i_txrsp.id == i_txdat.id);
  assign close_held = snprsp_valid_r && !snprsp_r.data && i_snprsp_open[held_htid] &&
    (DBID_W'(snprsp_r.htid) == i_txdat.id);
  assign dat_shut   = dat_snoop && (close_now || close_held);

  clb_hn_io_beat #(
    .DATA_W(DATA_W),
    .NUM_HT(NUM_HT)
  ) u_beat (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_valid     (i_txdat_valid && dat_have),
    .i_id        (i_txdat.id),
    .i_beat      (i_txdat.beat),
    .i_last      (i_txdat.last),
    .i_cancel    (!dat_snoop && i_txdat.cancel),
    .i_open      (dat_open),
    .i_live      (i_wdat_open | i_snpdat_open),
    .i_shut      (dat_shut),
    .i_close     (rsp_close),
    .i_close_htid(rsp_htid),
    .o_accept    (dat_accept),
    .o_htid      (dat_htid),
    .o_err_kind  (dat_err_kind)
  );

  always_comb begin
    dat_beat        = '0;
    dat_beat.htid   = dat_htid;
    dat_beat.beat   = i_txdat.beat;
    dat_beat.last   = i_txdat.last;
    dat_beat.own    = !dat_snoop;
    dat_beat.snoop  = dat_snoop;
    dat_beat.dirty  = dat_snoop && i_txdat.dirty;
    dat_beat.cancel = !dat_snoop && i_txdat.cancel;
  end

  // Queue accepted beats for the buffer
  assign dat_drop = i_txdat_valid && dat_have && !dat_accept;
  assign dat_pop  = !dat_empty && i_wdat_ready;
  assign dat_free = 2'(dat_pop) + 2'(dat_drop);

  clb_hn_io_credit #(
    .CREDITS (CPU_TXDAT_CREDITS),
    .MAX_FREE(2)
  ) u_txdat_credit (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_sweep_done(i_sweep_done),
    .i_arrive    (i_txdat_valid),
    .o_have      (dat_have),
    .i_free      (dat_free),
    .o_lcrd      (o_txdat_lcrd)
  );

  clb_fifo #(
    .WIDTH(WDAT_W),
    .DEPTH(CPU_TXDAT_CREDITS)
  ) u_dat_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (dat_accept),
    .i_data ({dat_beat, i_txdat_be, i_txdat_data}),
    .o_full (dat_full),
    .i_pop  (dat_pop),
    .o_data (dat_head),
    .o_empty(dat_empty),
    .o_count(dat_count)
  );

  assign o_wdat_valid = !dat_empty;
  assign o_wdat       = hn_beat_t'(dat_head[WDAT_W-1-:BEAT_W]);
  assign o_wdat_be    = dat_head[DATA_W+:STRB_W];
  assign o_wdat_data  = dat_head[DATA_W-1:0];

  // Pass CompAcks and snoop responses on at once, so their credit goes straight back
  assign rsp_id_ok = (32'(i_txrsp.id) < NUM_HT);
  assign rsp_take  = i_txrsp_valid && rsp_have && rsp_id_ok;

  clb_hn_io_credit #(
    .CREDITS (CPU_TXRSP_CREDITS),
    .MAX_FREE(1)
  ) u_txrsp_credit (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_sweep_done(i_sweep_done),
    .i_arrive    (i_txrsp_valid),
    .o_have      (rsp_have),
    .i_free      (i_txrsp_valid && rsp_have),
    .o_lcrd      (o_txrsp_lcrd)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_valid_r    <= 1'b0;
      snprsp_valid_r <= 1'b0;
    end else begin
      ack_valid_r    <= rsp_take && (i_txrsp.kind == CRSP_COMP_ACK);
      snprsp_valid_r <= rsp_take && (i_txrsp.kind == CRSP_SNP_RESP);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_take) begin
      ack_htid_r     <= i_txrsp.id[HT_IDX_W-1:0];
      snprsp_r.htid  <= i_txrsp.id[HT_IDX_W-1:0];
      snprsp_r.state <= i_txrsp.state;
      snprsp_r.data  <= i_txrsp.data;
    end
  end

  assign o_ack_valid    = ack_valid_r;
  assign o_ack_htid     = ack_htid_r;
  assign o_snprsp_valid = snprsp_valid_r;
  assign o_snprsp       = snprsp_r;

  // Report one dropped flit a cycle, requests first
  always_comb begin
    err_nxt      = '0;
    err_nxt.kind = ERR_NONE;
    err_nxt.port = cpu_port(PORT_IDX);
    err_nxt.chan = CH_TXREQ;
    if (i_txreq_valid && !req_have) begin
      err_nxt.kind = ERR_NO_CREDIT;
    end else if (req_drop) begin
      err_nxt.kind = ERR_BAD_OP;
    end
    if (err_nxt.kind != ERR_NONE) begin
      err_nxt.id   = i_txreq.txn_id;
      err_nxt.line = i_txreq.line;
    end else if (i_txdat_valid && (!dat_have || (dat_err_kind != ERR_NONE))) begin
      err_nxt.kind = dat_have ? dat_err_kind : ERR_NO_CREDIT;
      err_nxt.chan = CH_TXDAT;
      err_nxt.id   = i_txdat.id;
    end else if (i_txrsp_valid && (!rsp_have || !rsp_id_ok)) begin
      err_nxt.kind = rsp_have ? ERR_BAD_ID : ERR_NO_CREDIT;
      err_nxt.chan = CH_TXRSP;
      err_nxt.id   = i_txrsp.id;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
    end else begin
      err_r <= err_nxt;
    end
  end

  assign o_err = err_r;

  // Responses
  clb_link_lcrd u_rxrsp_lcrd (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_lcrd (i_rxrsp_lcrd),
    .i_take (rsp_send),
    .o_avail(o_send_rsp_ready)
  );

  assign rsp_send = i_send_rsp_valid && o_send_rsp_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rxrsp_valid_r <= 1'b0;
    end else begin
      rxrsp_valid_r <= rsp_send;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_send) begin
      rxrsp_r <= i_send_rsp;
    end
  end

  assign o_rxrsp_valid = i_rst_n && rxrsp_valid_r;
  assign o_rxrsp       = rxrsp_r;

  // Read data
  clb_link_lcrd u_rxdat_lcrd (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_lcrd (i_rxdat_lcrd),
    .i_take (dat_send),
    .o_avail(o_send_dat_ready)
  );

  assign dat_send = i_send_dat_valid && o_send_dat_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rxdat_valid_r <= 1'b0;
    end else begin
      rxdat_valid_r <= dat_send;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dat_send) begin
      rxdat_r      <= i_send_dat;
      rxdat_data_r <= i_send_dat_data;
    end
  end

  assign o_rxdat_valid = i_rst_n && rxdat_valid_r;
  assign o_rxdat       = rxdat_r;
  assign o_rxdat_data  = rxdat_data_r;

  // Snoops
  clb_link_lcrd u_rxsnp_lcrd (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_lcrd (i_rxsnp_lcrd),
    .i_take (snp_send),
    .o_avail(o_send_snp_ready)
  );

  assign snp_send = i_send_snp_valid && o_send_snp_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rxsnp_valid_r <= 1'b0;
    end else begin
      rxsnp_valid_r <= snp_send;
    end
  end

  always_ff @(posedge i_clk) begin
    if (snp_send) begin
      rxsnp_r <= i_send_snp;
    end
  end

  assign o_rxsnp_valid = i_rst_n && rxsnp_valid_r;
  assign o_rxsnp       = rxsnp_r;

`ifndef SYNTHESIS
  // Credits bound every receive queue
  req_room_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_push |-> !req_full);
  dat_room_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dat_accept |-> !dat_full);
  req_credit_sum_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(req_count) + 32'(u_txreq_credit.owed_r) + 32'(u_txreq_credit.given_r)) == CPU_TXREQ_CREDITS);
  dat_credit_sum_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(dat_count) + 32'(u_txdat_credit.owed_r) + 32'(u_txdat_credit.given_r)) == CPU_TXDAT_CREDITS);
  rsp_credit_sum_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(u_txrsp_credit.owed_r) + 32'(u_txrsp_credit.given_r)) == CPU_TXRSP_CREDITS);

  // Nothing is taken before the sweep ends
  no_req_in_sweep_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_sweep_done |-> (req_empty && dat_empty && !rsp_take));

  // Handshakes and events
  pop_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_pop |-> o_req_valid);
  wdat_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_wdat_valid && !i_wdat_ready) |=> (o_wdat_valid && $stable(
    o_wdat
  ) && $stable(
    o_wdat_data
  )));
  wdat_one_kind_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wdat_valid |-> (o_wdat.own != o_wdat.snoop));
  wdat_flags_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wdat_valid |-> !(o_wdat.own && o_wdat.dirty) && !(o_wdat.snoop && o_wdat.cancel));
  one_event_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_ack_valid && o_snprsp_valid));

  // Snoops never target the requester, so a tracker waits for one kind of data from a port, which
  // lets the data check end a line on either open bit
  one_data_kind_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_wdat_open & i_snpdat_open) == '0);

  // Snoop data sampled with the SnpResp without data that the snoop unit takes at the next edge, or
  // sampled at that edge, is BAD_ID; the snoop unit closes the snoop for later flits
  snpdat_with_no_data_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_snprsp_valid && !o_snprsp.data && i_snprsp_open[HT_W'(o_snprsp.htid)] &&
     $past(i_txdat_valid && dat_have && dat_snoop) && ($past(i_txdat.id) == DBID_W'(o_snprsp.htid))) |->
    $past(dat_err_kind == ERR_BAD_ID));
  snpdat_after_no_data_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_txdat_valid && dat_have && dat_snoop && o_snprsp_valid && !o_snprsp.data &&
     i_snprsp_open[HT_W'(o_snprsp.htid)] && (i_txdat.id == DBID_W'(o_snprsp.htid))) |-> (dat_err_kind == ERR_BAD_ID));

  // Only a response that the snoop unit takes closes snoop data, so a NO_WAITER one changes nothing
  close_taken_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rsp_close |=> (o_snprsp_valid && !o_snprsp.data && i_snprsp_open[HT_W'(o_snprsp.htid)]));
  err_port_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_err.kind != ERR_NONE) |-> (o_err.port == cpu_port(
    PORT_IDX
  )));
`endif

endmodule
