// Translation queue age and same-ID order

module clb_mmu_req_age #(
  parameter int NUM_Q = 16
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,

  input  logic [NUM_Q-1:0]            i_valid,
  input  logic [NUM_Q-1:0]            i_alloc,
  input  logic [NUM_Q-1:0]            i_same_id,
  input  logic [NUM_Q-1:0]            i_leave,

  output logic [NUM_Q-1:0][NUM_Q-1:0] o_older,
  output logic [NUM_Q-1:0][NUM_Q-1:0] o_same,
  output logic [NUM_Q-1:0]            o_head,
  output logic [NUM_Q-1:0]            o_id_head
);

  // Row i has bit j set when entry j is older than entry i
  logic [NUM_Q-1:0][NUM_Q-1:0] older_r;
  logic [NUM_Q-1:0][NUM_Q-1:0] dep_r;
  logic [NUM_Q-1:0][NUM_Q-1:0] older_nxt;
  logic [NUM_Q-1:0][NUM_Q-1:0] dep_nxt;

  // Write a new row from the entries still present, and clear a leaving entry's row and column
  always_comb begin
    for (int i = 0; i < NUM_Q; i++) begin
      if (i_alloc[i]) begin
        older_nxt[i] = i_valid & ~i_leave;
        dep_nxt[i]   = i_same_id & ~i_leave;
      end else if (i_leave[i]) begin
        older_nxt[i] = '0;
        dep_nxt[i]   = '0;
      end else begin
        older_nxt[i] = older_r[i] & ~i_leave;
        dep_nxt[i]   = dep_r[i] & ~i_leave;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      older_r <= '0;
      dep_r   <= '0;
    end else begin
      older_r <= older_nxt;
      dep_r   <= dep_nxt;
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_Q; i++) begin
      o_head[i]    = i_valid[i] && !(|older_r[i]);
      o_id_head[i] = i_valid[i] && !(|dep_r[i]);
    end
  end

  assign o_older = older_r;

  // Pairs of entries that share an ID, in either order
  always_comb begin
    for (int i = 0; i < NUM_Q; i++) begin
      for (int j = 0; j < NUM_Q; j++) begin
        o_same[i][j] = dep_r[i][j] || dep_r[j][i];
      end
    end
  end

`ifndef SYNTHESIS
  logic age_ok;

  // Exactly one of each valid pair is older, and same-ID bits are age bits
  always_comb begin
    age_ok = 1'b1;
    for (int i = 0; i < NUM_Q; i++) begin
      if (older_r[i][i] || ((older_r[i] & ~i_valid) != '0) || ((dep_r[i] & ~older_r[i]) != '0)) begin
        age_ok = 1'b0;
      end
      if (!i_valid[i] && ((older_r[i] != '0) || (dep_r[i] != '0))) begin
        age_ok = 1'b0;
      end
      for (int j = i + 1; j < NUM_Q; j++) begin
        if (i_valid[i] && i_valid[j] && (older_r[i][j] == older_r[j][i])) begin
          age_ok = 1'b0;
        end
      end
    end
  end

  // verilog_format: off
  age_ok_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    age_ok);

  alloc_onehot_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(i_alloc) && ((i_alloc & i_valid) == '0));

  leave_valid_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_leave & ~i_valid) == '0);

  same_id_valid_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_same_id & ~i_valid) == '0);

  // One head while any entry is valid
  head_onehot_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid != '0) |-> $onehot(o_head));
  // verilog_format: on
`endif

endmodule
