// Checker proof harness, write side

module clb_proof_wr_chk
  import clb_pkg::*;
#(
  parameter int DATA_W = 128,
  parameter int NUM_RD = 4,
  parameter int NUM_WR = 4,
  parameter int NUM_REGIONS = 2,
  localparam int RD_IDX_W = $clog2(NUM_RD),
  localparam int WR_IDX_W = $clog2(NUM_WR)
) (
  input logic                  i_clk,
  input logic                  i_rst_n,
  input logic                  i_psel,
  input logic                  i_penable,
  input logic                  i_pwrite,
  input logic [APB_ADDR_W-1:0] i_paddr,
  input logic [APB_DATA_W-1:0] i_pwdata,
  input logic [3:0]            i_pstrb,
  input logic [PROT_W-1:0]     i_pprot,
  input logic                  i_alloc_wr,
  input logic [WR_IDX_W-1:0]   i_alloc_wr_idx,
  input line_desc_t            i_alloc_desc,
  input logic                  i_wr_wait_data,
  input logic                  i_wr_unaccepted,
  input logic                  i_wr_busy,
  input logic                  i_rd_unaccepted,
  input logic                  i_link_err
);

  logic                  o_pready;
  logic [APB_DATA_W-1:0] o_prdata;
  logic                  o_pslverr;
  logic                  o_irq;
  logic                  o_chk_rd_valid;
  logic                  o_chk_wr_valid;
  logic [RD_IDX_W-1:0]   o_chk_rd_idx;
  logic [WR_IDX_W-1:0]   o_chk_wr_idx;
  logic                  o_chk_pass;
  logic                  o_chk_snoop;
  logic                  o_strong;
  logic                  o_stop_rd;
  logic                  o_stop_wr;

  clb_check #(
    .DATA_W     (DATA_W),
    .NUM_RD     (NUM_RD),
    .NUM_WR     (NUM_WR),
    .NUM_REGIONS(NUM_REGIONS)
  ) u_dut (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_psel              (i_psel),
    .i_penable           (i_penable),
    .i_pwrite            (i_pwrite),
    .i_paddr             (i_paddr),
    .i_pwdata            (i_pwdata),
    .i_pstrb             (i_pstrb),
    .i_pprot             (i_pprot),
    .o_pready            (o_pready),
    .o_prdata            (o_prdata),
    .o_pslverr           (o_pslverr),
    .o_irq               (o_irq),
    .i_alloc_rd          (1'b0),
    .i_alloc_wr          (i_alloc_wr),
    .i_alloc_rd_idx      ('0),
    .i_alloc_wr_idx      (i_alloc_wr_idx),
    .i_alloc_desc        (i_alloc_desc),
    .i_alloc_rd_pend     (1'b0),
    .i_pend_chk_valid    (1'b0),
    .i_pend_chk_idx      ('0),
    .i_pend_chk_line     ('0),
    .i_pend_chk_master   ('0),
    .i_pend_chk_tag      ('0),
    .i_pend_chk_nonsecure(1'b0),
    .o_chk_rd_valid      (o_chk_rd_valid),
    .o_chk_wr_valid      (o_chk_wr_valid),
    .o_chk_rd_idx        (o_chk_rd_idx),
    .o_chk_wr_idx        (o_chk_wr_idx),
    .o_chk_pass          (o_chk_pass),
    .o_chk_snoop         (o_chk_snoop),
    .o_strong            (o_strong),
    .o_stop_rd           (o_stop_rd),
    .o_stop_wr           (o_stop_wr),
    .i_wr_wait_data      (i_wr_wait_data),
    .i_wr_unaccepted     (i_wr_unaccepted),
    .i_wr_busy           (i_wr_busy),
    .i_rd_unaccepted     (i_rd_unaccepted),
    .i_link_err          (i_link_err)
  );

  // Reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Neighbour behaviour: APB keeps its protocol, and the splitter allocates only while not stopped
  logic apb_setup_r;
  logic apb_access_r;
  logic [APB_ADDR_W+APB_DATA_W+4+PROT_W:0] apb_payload_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_setup_r  <= 1'b0;
      apb_access_r <= 1'b0;
    end else begin
      apb_setup_r  <= i_psel && !i_penable;
      apb_access_r <= i_psel && i_penable && !o_pready;
    end
    apb_payload_r <= {i_pwrite, i_paddr, i_pwdata, i_pstrb, i_pprot};
  end

  always_comb begin
    if (!i_rst_n) assume (!i_psel && !i_alloc_wr);
    if (apb_setup_r || apb_access_r) begin
      assume (i_psel && i_penable);
      assume ({i_pwrite, i_paddr, i_pwdata, i_pstrb, i_pprot} == apb_payload_r);
    end else begin
      assume (!i_penable);
    end
    if (i_alloc_wr) assume (!o_stop_wr);
  end

  // Shadow of the two check stages
  logic [1:0]                alloc_r;
  logic [1:0][WR_IDX_W-1:0]  idx_r;
  logic                      strong_r;
  logic                      quiet_r;
  logic                      run_r;
  logic                      busy_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r <= '0;
      run_r   <= 1'b0;
    end else begin
      alloc_r <= {alloc_r[0], i_alloc_wr};
      run_r   <= 1'b1;
    end
    idx_r    <= {idx_r[0], i_alloc_wr_idx};
    strong_r    <= o_strong;
    busy_last_r <= i_wr_busy;
    quiet_r  <= !i_wr_busy && o_stop_wr && !i_alloc_wr;
  end

  // The trackers become busy only through an allocation
  always_comb begin
    if (run_r && !busy_last_r && !alloc_r[0]) assume (!i_wr_busy);
  end

  always @(posedge i_clk) begin
    if (i_rst_n && started_r) begin
`ifdef CLB_PROOF_WR_CHK
      // Every allocated write line gets one check result, two cycles later, for its own tracker
      assert (o_chk_wr_valid == alloc_r[1]);
      if (o_chk_wr_valid) assert (o_chk_wr_idx == idx_r[1]);

      // The ordering mode changes only while no write line is allocated and writes are stopped
      if (run_r && (o_strong != strong_r)) assert (quiet_r);

      // The commit holds writes stopped from its start to its apply cycle
      if (u_dut.u_commit.state_r != 2'd0) assert (o_stop_wr);
      if (u_dut.u_commit.state_r == 2'd3) begin
        assert (!(u_dut.mode_change && busy_last_r));
      end
`endif
    end
  end

  // Witnesses
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (run_r && (o_strong != strong_r));
      cover (o_chk_wr_valid && !o_chk_pass);
    end
  end

endmodule
