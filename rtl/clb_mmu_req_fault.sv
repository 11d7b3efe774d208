// Translation queue fault reports and local errors

module clb_mmu_req_fault
  import clb_mmu_pkg::*;
#(
  parameter int ID_W = 8,
  parameter int NUM_Q = 16,
  parameter bit IS_WRITE = 1'b0
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,

  // Entries and their order
  input  logic [NUM_Q-1:0]            i_fault,
  input  logic [NUM_Q-1:0]            i_reported,
  input  logic [NUM_Q-1:0][NUM_Q-1:0] i_older,
  input  logic [NUM_Q-1:0]            i_head,
  input  logic [NUM_Q-1:0]            i_id_head,
  input  logic [NUM_Q-1:0]            i_idle,
  input  logic [NUM_Q-1:0]            i_aw_ok,
  input  logic                        i_idt_ok,
  input  logic                        i_issue_busy,

  // Entry fields
  input  logic [NUM_Q-1:0]            i_gen,
  input  logic [NUM_Q-1:0][ID_W-1:0]  i_id,
  input  logic [NUM_Q-1:0][LEN_W-1:0] i_len,
  input  fault_rec_t [NUM_Q-1:0]      i_rec,

  // Fault released to the local responses, and fault reported
  output logic                        o_waiting,
  output logic                        o_go,
  output logic [NUM_Q-1:0]            o_sel,
  output logic [ID_W-1:0]             o_id,
  output logic                        o_gen,
  output logic                        o_busy,
  output logic [NUM_Q-1:0]            o_report_sel,

  // Local error responses
  output logic                        o_err_valid,
  input  logic                        i_err_ready,
  output logic [ID_W-1:0]             o_err_id,
  output logic [LEN_W-1:0]            o_err_len,
  input  logic                        i_wdec_ready,

  // Fault report
  output logic                        o_fault_valid,
  output fault_rec_t                  o_fault
);

  logic                 err_valid_r;
  logic [ID_W-1:0]      err_id_r;
  logic [LEN_W-1:0]     err_len_r;
  logic                 fault_valid_r;
  fault_rec_t           fault_r;

  logic                 err_handshake;
  logic [NUM_Q-1:0]     err_cand;
  logic [LEN_W-1:0]     err_len;
  logic [NUM_Q-1:0]     report_cand;
  fault_rec_t           report_rec;

  // Release a reported fault once its ID is idle. A write fault also waits for an empty issue
  // register, so that its drop decision follows the forward decision of the write before it.
  always_comb begin
    for (int i = 0; i < NUM_Q; i++) begin
      err_cand[i] = i_fault[i] && i_reported[i] && (IS_WRITE ? i_head[i] : i_id_head[i])
                 && i_idle[i] && i_aw_ok[i] && !(IS_WRITE && i_issue_busy);
    end
  end

  assign o_waiting     = |err_cand;

  clb_mmu_req_oldest #(
    .NUM_Q(NUM_Q)
  ) u_err_pick (
    .i_req  (err_cand),
    .i_older(i_older),
    .o_grant(o_sel)
  );

  assign err_handshake = o_err_valid && i_err_ready;
  assign o_go          = (!err_valid_r || err_handshake) && (|err_cand) && i_idt_ok;

  always_comb begin
    o_id    = '0;
    err_len = '0;
    o_gen   = 1'b0;
    for (int i = 0; i < NUM_Q; i++) begin
      if (o_sel[i]) begin
        o_id    = o_id | i_id[i];
        err_len = err_len | i_len[i];
        o_gen   = o_gen | i_gen[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      err_id_r    <= '0;
      err_len_r   <= '0;
    end else if (o_go) begin
      err_valid_r <= 1'b1;
      err_id_r    <= o_id;
      err_len_r   <= err_len;
    end else if (err_handshake) begin
      err_valid_r <= 1'b0;
    end
  end

  assign o_busy = err_valid_r;

  // A write fault hands over its response and its drop decision in one cycle
  assign o_err_valid = err_valid_r && (!IS_WRITE || i_wdec_ready) && i_rst_n;
  assign o_err_id    = err_id_r;
  assign o_err_len   = err_len_r;

  // Report each fault once, oldest first
  assign report_cand  = i_fault & ~i_reported;

  clb_mmu_req_oldest #(
    .NUM_Q(NUM_Q)
  ) u_report_pick (
    .i_req  (report_cand),
    .i_older(i_older),
    .o_grant(o_report_sel)
  );

  always_comb begin
    report_rec = '0;
    for (int i = 0; i < NUM_Q; i++) begin
      if (o_report_sel[i]) begin
        report_rec = report_rec | i_rec[i];
      end
    end
    report_rec.write = IS_WRITE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_valid_r <= 1'b0;
      fault_r       <= '0;
    end else begin
      fault_valid_r <= |report_cand;
      if (|report_cand) begin
        fault_r <= report_rec;
      end
    end
  end

  assign o_fault_valid = fault_valid_r && i_rst_n;
  assign o_fault       = fault_r;

`ifndef SYNTHESIS
  // verilog_format: off
  // The hand-off holds until taken
  err_stable_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_err_valid && !i_err_ready |=> o_err_valid && $stable(o_err_id) && $stable(o_err_len));

  // Only faults leave for a local response, and only once reported
  err_fault_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_go |-> |(o_sel & i_fault));

  err_reported_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_go |-> |(o_sel & i_reported));
  // verilog_format: on
`endif

endmodule
