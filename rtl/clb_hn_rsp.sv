// Home node response and data issue

module clb_hn_rsp
  import clb_pkg::*;
  import clb_link_pkg::*;
  import clb_hn_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_IO = 2,
  parameter int NUM_CPU = 4,
  localparam int NUM_PORT = NUM_IO + NUM_CPU
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,

  // Responses without data
  input  logic        [NUM_PORT-1:0]           i_nrsp_valid,
  output logic        [NUM_PORT-1:0]           o_nrsp_ready,
  input  hn_rsp_req_t [NUM_PORT-1:0]           i_nrsp,

  // Responses with data
  input  logic        [NUM_PORT-1:0]           i_drsp_valid,
  output logic        [NUM_PORT-1:0]           o_drsp_ready,
  input  hn_rsp_req_t [NUM_PORT-1:0]           i_drsp,
  output logic        [NUM_PORT-1:0]           o_drsp_done_valid,
  output logic        [NUM_PORT-1:0][HT_IDX_W-1:0] o_drsp_done_htid,

  // Buffer sinks
  output logic [NUM_PORT-1:0]                  o_rd_valid,
  input  logic [NUM_PORT-1:0]                  i_rd_ready,
  output logic [NUM_PORT-1:0][HT_IDX_W-1:0]    o_rd_htid,
  input  logic [NUM_PORT-1:0]                  i_out_valid,
  output logic [NUM_PORT-1:0]                  o_out_ready,
  input  logic [NUM_PORT-1:0][DATA_W-1:0]      i_out_data,
  input  logic [NUM_PORT-1:0][BEAT_NUM_W-1:0]  i_out_beat,
  input  logic [NUM_PORT-1:0]                  i_out_last,

  // I/O ports
  output logic   [NUM_IO-1:0][RSP_LANES-1:0]   o_io_rsp_valid,
  input  logic   [NUM_IO-1:0][RSP_LANES-1:0]   i_io_rsp_ready,
  output rxrsp_t [NUM_IO-1:0][RSP_LANES-1:0]   o_io_rsp,
  output logic   [NUM_IO-1:0]                  o_io_dat_valid,
  input  logic   [NUM_IO-1:0]                  i_io_dat_ready,
  output rxdat_t [NUM_IO-1:0]                  o_io_dat,
  output logic   [NUM_IO-1:0][DATA_W-1:0]      o_io_dat_data,

  // Cache ports
  output logic   [NUM_CPU-1:0]                 o_cpu_rsp_valid,
  input  logic   [NUM_CPU-1:0]                 i_cpu_rsp_ready,
  output chrsp_t [NUM_CPU-1:0]                 o_cpu_rsp,
  output logic   [NUM_CPU-1:0]                 o_cpu_dat_valid,
  input  logic   [NUM_CPU-1:0]                 i_cpu_dat_ready,
  output chdat_t [NUM_CPU-1:0]                 o_cpu_dat,
  output logic   [NUM_CPU-1:0][DATA_W-1:0]     o_cpu_dat_data
);

  localparam int BEATS = LINE_W / DATA_W;

  // Line issue, one per port
  logic        [NUM_PORT-1:0] send_valid;
  logic        [NUM_PORT-1:0] send_ready;
  hn_rsp_req_t [NUM_PORT-1:0] head;

  for (genvar p = 0; p < NUM_PORT; p++) begin : g_line
    clb_hn_rsp_line u_line (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_drsp_valid(i_drsp_valid[p]),
      .o_drsp_ready(o_drsp_ready[p]),
      .i_drsp      (i_drsp[p]),
      .o_rd_valid  (o_rd_valid[p]),
      .i_rd_ready  (i_rd_ready[p]),
      .o_rd_htid   (o_rd_htid[p]),
      .i_out_valid (i_out_valid[p]),
      .o_out_ready (o_out_ready[p]),
      .i_out_last  (i_out_last[p]),
      .o_send_valid(send_valid[p]),
      .i_send_ready(send_ready[p]),
      .o_head      (head[p]),
      .o_done_valid(o_drsp_done_valid[p]),
      .o_done_htid (o_drsp_done_htid[p])
    );
  end

  // I/O ports
  for (genvar p = 0; p < NUM_IO; p++) begin : g_io
    logic   [RSP_LANES-1:0] hold_valid_r;
    rxrsp_t [RSP_LANES-1:0] hold_r;
    logic   [RSP_LANES-1:0] to_lane;
    logic   [RSP_LANES-1:0] lane_valid;
    logic   [RSP_LANES-1:0] lane_sent;
    rxrsp_t                 flit;

    // Form the response flit
    always_comb begin
      flit        = '0;
      flit.kind   = (i_nrsp[p].kind == RK_WRITE_GRANT) ? RSP_WRITE_GRANT : RSP_COMP;
      flit.cls    = i_nrsp[p].cls;
      flit.txn_id = i_nrsp[p].txn_id;
      flit.dbid   = DBID_W'(i_nrsp[p].htid);
      flit.err    = i_nrsp[p].err;
    end

    // Steer a new response to the first lane that holds nothing
    assign to_lane[0]      = !hold_valid_r[0];
    assign to_lane[1]      = hold_valid_r[0] && !hold_valid_r[1];
    assign o_nrsp_ready[p] = !(hold_valid_r[0] && hold_valid_r[1]);

    for (genvar l = 0; l < RSP_LANES; l++) begin : g_lane
      assign lane_valid[l]        = hold_valid_r[l] || (i_nrsp_valid[p] && to_lane[l]);
      assign lane_sent[l]         = lane_valid[l] && i_io_rsp_ready[p][l];
      assign o_io_rsp_valid[p][l] = lane_valid[l];
      assign o_io_rsp[p][l]       = hold_valid_r[l] ? hold_r[l] : flit;

      // Hold a response its lane could not take
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          hold_valid_r[l] <= 1'b0;
        end else begin
          hold_valid_r[l] <= lane_valid[l] && !lane_sent[l];
        end
      end

      always_ff @(posedge i_clk) begin
        if (!hold_valid_r[l] && lane_valid[l]) begin
          hold_r[l] <= flit;
        end
      end
    end

    // Form the data flit
    always_comb begin
      o_io_dat[p]        = '0;
      o_io_dat[p].txn_id = head[p].txn_id;
      o_io_dat[p].beat   = i_out_beat[p];
      o_io_dat[p].err    = head[p].err;
      o_io_dat[p].last   = i_out_last[p];
    end

    assign o_io_dat_valid[p] = send_valid[p];
    assign o_io_dat_data[p]  = i_out_data[p];
    assign send_ready[p]     = i_io_dat_ready[p];
  end

  // Cache ports
  for (genvar c = 0; c < NUM_CPU; c++) begin : g_cpu
    localparam int P = NUM_IO + c;

    // Form the response flit
    always_comb begin
      o_cpu_rsp[c]        = '0;
      o_cpu_rsp[c].kind   = (i_nrsp[P].kind == RK_WRITE_GRANT) ? CHRSP_WRITE_GRANT : CHRSP_COMP;
      o_cpu_rsp[c].txn_id = i_nrsp[P].txn_id;
      o_cpu_rsp[c].dbid   = DBID_W'(i_nrsp[P].htid);
      o_cpu_rsp[c].state  = i_nrsp[P].state;
      o_cpu_rsp[c].err    = i_nrsp[P].err;
    end

    assign o_cpu_rsp_valid[c] = i_nrsp_valid[P];
    assign o_nrsp_ready[P]    = i_cpu_rsp_ready[c];

    // Form the data flit
    always_comb begin
      o_cpu_dat[c]        = '0;
      o_cpu_dat[c].txn_id = head[P].txn_id;
      o_cpu_dat[c].dbid   = DBID_W'(head[P].htid);
      o_cpu_dat[c].state  = head[P].state;
      o_cpu_dat[c].beat   = i_out_beat[P];
      o_cpu_dat[c].err    = head[P].err;
      o_cpu_dat[c].last   = i_out_last[P];
    end

    assign o_cpu_dat_valid[c] = send_valid[P];
    assign o_cpu_dat_data[c]  = i_out_data[P];
    assign send_ready[P]      = i_cpu_dat_ready[c];
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_PORT; p++) begin : g_check
    nrsp_kind_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_nrsp_valid[p] |-> (i_nrsp[p].kind != RK_COMP_DATA));
    nrsp_stable_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_nrsp_valid[p] && !o_nrsp_ready[p]) |=> (i_nrsp_valid[p] && $stable(
      i_nrsp[p]
    )));
    last_beat_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_valid[p] |-> (i_out_last[p] == (i_out_beat[p] == BEAT_NUM_W'(BEATS - 1))));
  end

  for (genvar p = 0; p < NUM_IO; p++) begin : g_io_check
    one_lane_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(g_io[p].to_lane));
    io_dat_stable_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_io_dat_valid[p] && !i_io_dat_ready[p]) |=> (o_io_dat_valid[p] && $stable(o_io_dat[p]) && $stable(
      o_io_dat_data[p]
    )));
    for (genvar l = 0; l < RSP_LANES; l++) begin : g_lane_check
      lane_stable_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_io_rsp_valid[p][l] && !i_io_rsp_ready[p][l]) |=> (o_io_rsp_valid[p][l] && $stable(
        o_io_rsp[p][l]
      )));
    end
  end

  for (genvar c = 0; c < NUM_CPU; c++) begin : g_cpu_check
    cpu_dat_stable_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_cpu_dat_valid[c] && !i_cpu_dat_ready[c]) |=> (o_cpu_dat_valid[c] && $stable(o_cpu_dat[c]) && $stable(
      o_cpu_dat_data[c]
    )));
  end
`endif

endmodule
