// MMU write data path proof harness

module clb_mmu_proof_wdat
  import clb_mmu_pkg::*;
#(
  parameter int DATA_W = 128,
  parameter int NUM_DEC = 4,
  localparam int STRB_W = DATA_W / 8,
  localparam int TAG_BITS = 2,
  localparam int DEPTH = 8,
  localparam int CNT_W = 4
) (
  input logic              i_clk,
  input logic              i_rst_n,
  input logic              i_wvalid,
  input logic [DATA_W-1:0] i_wdata,
  input logic [STRB_W-1:0] i_wstrb,
  input logic              i_wlast,
  input logic              i_m_wready,
  input logic              i_dec_valid,
  input logic              i_dec_drop
);

  logic              o_wready;
  logic              o_m_wvalid;
  logic [DATA_W-1:0] o_m_wdata;
  logic [STRB_W-1:0] o_m_wstrb;
  logic              o_m_wlast;
  logic              o_dec_ready;
  logic              o_drop_done;

  clb_mmu_wdat #(
    .DATA_W(DATA_W),
    .NUM_DEC(NUM_DEC)
  ) u_dut (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_wvalid   (i_wvalid),
    .o_wready   (o_wready),
    .i_wdata    (i_wdata),
    .i_wstrb    (i_wstrb),
    .i_wlast    (i_wlast),
    .o_m_wvalid (o_m_wvalid),
    .i_m_wready (i_m_wready),
    .o_m_wdata  (o_m_wdata),
    .o_m_wstrb  (o_m_wstrb),
    .o_m_wlast  (o_m_wlast),
    .i_dec_valid(i_dec_valid),
    .i_dec_drop (i_dec_drop),
    .o_dec_ready(o_dec_ready),
    .o_drop_done(o_drop_done)
  );

  // Reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Neighbour behaviour: the upstream master keeps WVALID until the beat is taken
  logic w_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_wait_r <= 1'b0;
    end else begin
      w_wait_r <= i_wvalid && !o_wready;
    end
  end

  always_comb begin
    if (!i_rst_n) assume (!i_wvalid && !i_dec_valid);
    if (w_wait_r) assume (i_wvalid);
  end

  // Handshakes
  logic dec_take;
  logic w_take;
  logic m_w_take;

  assign dec_take = i_dec_valid && o_dec_ready;
  assign w_take   = i_wvalid && o_wready;
  assign m_w_take = o_m_wvalid && i_m_wready;

  // Decision shadow in AW order, and the beats of the oldest decision's burst taken so far
  logic [DEPTH-1:0] dec_drop_r;
  logic [CNT_W-1:0] dec_count_r;
  logic [CNT_W-1:0] dec_after_pop;
  logic             dec_pop;

  assign dec_pop       = w_take && i_wlast;
  assign dec_after_pop = dec_count_r - CNT_W'(dec_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_count_r <= '0;
    end else begin
      dec_count_r <= dec_count_r + CNT_W'(dec_take) - CNT_W'(dec_pop);
      if (dec_pop) begin
        for (int k = 0; k < DEPTH - 1; k++) begin
          dec_drop_r[k] <= dec_drop_r[k+1];
        end
      end
      if (dec_take) begin
        dec_drop_r[dec_after_pop] <= i_dec_drop;
      end
    end
  end

  // Forwarded beat shadow in upstream order. Only the low TAG_BITS data and strobe bits are kept and
  // checked, because the unit moves every bit of a beat alike.
  logic             fwd_take;
  logic             drop_take;
  logic [DEPTH-1:0][TAG_BITS-1:0] fw_data_r;
  logic [DEPTH-1:0][TAG_BITS-1:0] fw_strb_r;
  logic [DEPTH-1:0]            fw_last_r;
  logic [CNT_W-1:0]            fw_count_r;
  logic [CNT_W-1:0]            fw_after_pop;
  logic                        drop_last_r;

  assign fwd_take     = w_take && (dec_count_r != '0) && !dec_drop_r[0];
  assign drop_take    = w_take && (dec_count_r != '0) && dec_drop_r[0];
  assign fw_after_pop = fw_count_r - CNT_W'(m_w_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fw_count_r  <= '0;
      drop_last_r <= 1'b0;
    end else begin
      fw_count_r  <= fw_count_r + CNT_W'(fwd_take) - CNT_W'(m_w_take);
      drop_last_r <= drop_take && i_wlast;
      if (m_w_take) begin
        for (int k = 0; k < DEPTH - 1; k++) begin
          fw_data_r[k] <= fw_data_r[k+1];
          fw_strb_r[k] <= fw_strb_r[k+1];
          fw_last_r[k] <= fw_last_r[k+1];
        end
      end
      if (fwd_take) begin
        fw_data_r[fw_after_pop] <= i_wdata[TAG_BITS-1:0];
        fw_strb_r[fw_after_pop] <= i_wstrb[TAG_BITS-1:0];
        fw_last_r[fw_after_pop] <= i_wlast;
      end
    end
  end

  // Slot k of the unit's decision FIFO
  function automatic logic dec_at(input int k);
    return u_dut.dec_drop_r[(32'(u_dut.dec_rd_ptr_r) + k) % NUM_DEC];
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef CLB_MMU_PROOF_WDAT_BEATS
      // A beat is taken only behind its decision, and only a forwarded beat goes downstream,
      // once, unchanged and in order
      if (w_take) assert (dec_count_r != '0);
      if (o_m_wvalid) begin
        assert (fw_count_r != '0);
        assert ((o_m_wdata[TAG_BITS-1:0] == fw_data_r[0]) && (o_m_wstrb[TAG_BITS-1:0] == fw_strb_r[0])
                && (o_m_wlast == fw_last_r[0]));
      end

      // Dropped beats are taken at full rate
      if ((dec_count_r != '0) && dec_drop_r[0]) assert (o_wready);

      // Each dropped burst gives one done, the cycle after its WLAST
      assert (o_drop_done == drop_last_r);

      // Tie the shadow to the decision FIFO and the slice
      assert (dec_count_r == CNT_W'(u_dut.dec_count_r));
      for (int k = 0; k < NUM_DEC; k++) begin
        if (k < 32'(dec_count_r)) assert (dec_drop_r[k] == dec_at(k));
      end
      assert (32'(u_dut.dec_wr_ptr_r) == ((32'(u_dut.dec_rd_ptr_r) + 32'(u_dut.dec_count_r)) % NUM_DEC));
      assert (fw_count_r == CNT_W'(u_dut.u_slice.out_valid_r) + CNT_W'(u_dut.u_slice.skid_valid_r));
      if (u_dut.u_slice.skid_valid_r) begin
        assert ((u_dut.u_slice.skid_data_r[TAG_BITS-1+STRB_W+1:STRB_W+1] == fw_data_r[1])
                && (u_dut.u_slice.skid_data_r[TAG_BITS:1] == fw_strb_r[1])
                && (u_dut.u_slice.skid_data_r[0] == fw_last_r[1]));
      end
`endif
    end
  end

  // Full rate while the downstream is ready: once it was ready in the last cycle and is ready in
  // this one, a beat behind its decision never waits
  logic m_ready_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_ready_last_r <= 1'b0;
    end else begin
      m_ready_last_r <= i_m_wready;
    end
  end

`ifdef CLB_MMU_PROOF_WDAT_LIVE
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (m_ready_last_r && i_m_wready && (dec_count_r != '0)) assert (o_wready);
      cover (m_ready_last_r && i_m_wready && fwd_take && m_w_take && (fw_count_r != '0));
      cover (i_m_wready && i_wvalid && (dec_count_r != '0) && !o_wready);
    end
  end
`endif

  // Witnesses: a dropped burst of several beats beside forwarded beats, and the skid entry in use
  logic dropped_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dropped_beat_r <= 1'b0;
    end else if (drop_take && !i_wlast) begin
      dropped_beat_r <= 1'b1;
    end
  end

`ifndef CLB_MMU_PROOF_WDAT_LIVE
  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef CLB_MMU_PROOF_WDAT_BEATS
      cover (o_drop_done && dropped_beat_r && (fw_count_r != '0));
      cover (u_dut.u_slice.skid_valid_r && m_w_take && o_m_wlast);
`endif
`ifdef CLB_MMU_PROOF_UNITS
      cover (u_dut.u_slice.skid_valid_r && drop_take);
`endif
    end
  end
`endif

endmodule
