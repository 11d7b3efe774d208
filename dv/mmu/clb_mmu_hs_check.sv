// Valid and ready rules of one channel

module clb_mmu_hs_check #(
  parameter int W = 8,
  parameter string NAME = "channel"
) (
  input  logic         i_clk,
  input  logic         i_rst_n,
  input  logic         i_valid,
  input  logic         i_ready,
  input  logic [W-1:0] i_payload
);

  // Count handshakes for the test's progress lines
  int unsigned transfers;

  initial transfers = 0;

  always @(posedge i_clk) if (i_rst_n && i_valid && i_ready) transfers++;

  a_valid_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !i_ready |=> i_valid)
    else $error("%s: VALID dropped before READY", NAME);

  a_payload_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !i_ready |=> $stable(i_payload))
    else $error("%s: payload changed while VALID waited for READY", NAME);

  a_valid_known: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown(i_valid))
    else $error("%s: VALID unknown", NAME);

  a_payload_known: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> !$isunknown(i_payload))
    else $error("%s: payload unknown while VALID", NAME);

endmodule
