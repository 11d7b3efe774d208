// Region table commit control

module clb_check_commit (
  input logic i_clk,
  input logic i_rst_n,

  // COMMIT written while idle
  input logic i_start,

  // Check pipeline holds or takes a line
  input logic i_pipe_busy,

  // Shadow ordering mode differs from the active one
  input logic i_mode_change,

  // Drain status from the trackers
  input logic i_wr_wait_data,
  input logic i_wr_unaccepted,
  input logic i_wr_busy,
  input logic i_rd_unaccepted,

  output logic o_busy,
  output logic o_stop_rd,
  output logic o_stop_wr,
  output logic o_apply
);

  // Tracker status lags its events by up to two cycles, so every wait
  // on it starts only after this many quiet cycles.
  localparam int SETTLE_CYCLES = 2;
  localparam int SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  typedef enum logic [1:0] {
    COMMIT_IDLE,
    COMMIT_WAIT_DATA,
    COMMIT_DRAIN,
    COMMIT_APPLY
  } commit_state_e;

  commit_state_e                state_r;
  commit_state_e                state_nxt;
  logic          [SETTLE_W-1:0] settle_r;
  logic          [SETTLE_W-1:0] settle_nxt;
  logic                         stop_rd_r;
  logic                         stop_rd_nxt;
  logic                         stop_wr_r;
  logic                         stop_wr_nxt;

  logic                         settled;
  logic                         data_ready;
  logic                         drained;

  assign settled    = (settle_r == SETTLE_W'(SETTLE_CYCLES));
  assign data_ready = settled && !i_wr_wait_data;
  assign drained    = settled
                   && !i_pipe_busy
                   && !i_rd_unaccepted
                   && !i_wr_unaccepted
                   && !(i_mode_change && i_wr_busy);

  // Next state
  always_comb begin
    state_nxt   = state_r;
    settle_nxt  = settle_r;
    stop_rd_nxt = stop_rd_r;
    stop_wr_nxt = stop_wr_r;

    unique case (state_r)
      COMMIT_IDLE: begin
        settle_nxt = '0;
        if (i_start) begin
          state_nxt   = COMMIT_WAIT_DATA;
          stop_wr_nxt = 1'b1;
        end
      end

      // Count quiet cycles after the write stop before trusting the data wait
      COMMIT_WAIT_DATA: begin
        if (!settled) begin
          settle_nxt = settle_r + 1'b1;
        end
        if (data_ready) begin
          state_nxt   = COMMIT_DRAIN;
          settle_nxt  = '0;
          stop_rd_nxt = 1'b1;
        end
      end

      // Count cycles with an empty pipeline, then wait for the trackers
      COMMIT_DRAIN: begin
        if (i_pipe_busy) begin
          settle_nxt = '0;
        end else if (!settled) begin
          settle_nxt = settle_r + 1'b1;
        end
        if (drained) begin
          state_nxt = COMMIT_APPLY;
        end
      end

      COMMIT_APPLY: begin
        state_nxt   = COMMIT_IDLE;
        settle_nxt  = '0;
        stop_rd_nxt = 1'b0;
        stop_wr_nxt = 1'b0;
      end

      default: begin
        state_nxt = COMMIT_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= COMMIT_IDLE;
      settle_r  <= '0;
      stop_rd_r <= 1'b0;
      stop_wr_r <= 1'b0;
    end else begin
      state_r   <= state_nxt;
      settle_r  <= settle_nxt;
      stop_rd_r <= stop_rd_nxt;
      stop_wr_r <= stop_wr_nxt;
    end
  end

  assign o_busy    = (state_r != COMMIT_IDLE);
  assign o_stop_rd = stop_rd_r;
  assign o_stop_wr = stop_wr_r;
  assign o_apply   = (state_r == COMMIT_APPLY);

  // verilog_format: off
`ifndef SYNTHESIS
  stop_order_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stop_rd |-> o_stop_wr);
  stop_busy_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_busy == o_stop_wr);
  stop_wr_at_once_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start && !o_busy |=> o_stop_wr);
  stop_rd_after_data_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $rose(o_stop_rd) |-> $past(!i_wr_wait_data));
  apply_empty_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_apply |-> o_stop_rd && !i_pipe_busy);
  apply_drained_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_apply |-> $past(!i_rd_unaccepted && !i_wr_unaccepted && !(i_mode_change && i_wr_busy)));
  apply_once_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_apply |=> !o_busy && !o_stop_rd && !o_stop_wr);
  settle_range_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    settle_r <= SETTLE_W'(SETTLE_CYCLES));
`endif
// verilog_format: on

endmodule
