// Translation queue oldest pick

module clb_mmu_req_oldest #(
  parameter int NUM_Q = 16
) (
  input  logic [NUM_Q-1:0]            i_req,
  input  logic [NUM_Q-1:0][NUM_Q-1:0] i_older,
  output logic [NUM_Q-1:0]            o_grant
);

  // Grant each requester with no older requester
  always_comb begin
    for (int i = 0; i < NUM_Q; i++) begin
      o_grant[i] = i_req[i] && !(|(i_req & i_older[i]));
    end
  end

endmodule
