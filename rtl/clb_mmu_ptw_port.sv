// Walker read port

module clb_mmu_ptw_port
  import clb_mmu_pkg::*;
  import clb_onehot_pkg::*;
#(
  parameter int NUM_WALK = 4
) (
  input  logic                           i_clk,
  input  logic                           i_rst_n,

  // Slot reads
  input  logic [NUM_WALK-1:0]            i_read_req,
  input  logic [NUM_WALK-1:0][PA_W-1:0]  i_read_addr,
  input  logic [NUM_WALK-1:0]            i_read_ns,
  output logic [NUM_WALK-1:0]            o_read_grant,
  output logic [NUM_WALK-1:0]            o_read_valid,
  output logic [WALK_DATA_W-1:0]         o_read_data,
  output logic                           o_read_err,

  // Walk port
  output logic                           o_walk_arvalid,
  input  logic                           i_walk_arready,
  output logic [WALK_ID_W-1:0]           o_walk_arid,
  output logic [PA_W-1:0]                o_walk_araddr,
  output logic [PROT_W-1:0]              o_walk_arprot,
  input  logic                           i_walk_rvalid,
  output logic                           o_walk_rready,
  input  logic [WALK_ID_W-1:0]           i_walk_rid,
  input  logic [WALK_DATA_W-1:0]         i_walk_rdata,
  input  logic [RESP_W-1:0]              i_walk_rresp,
  input  logic                           i_walk_rlast
);

  localparam int SLOT_W = WALK_ID_W;

  logic                   ar_free;
  logic                   read_valid;
  logic                   ar_valid_r;
  logic [SLOT_W-1:0]      ar_id_r;
  logic [PA_W-1:0]        ar_addr_r;
  logic                   ar_ns_r;
  logic                   rready_r;
  logic                   r_valid_r;
  logic [SLOT_W-1:0]      r_id_r;
  logic [WALK_DATA_W-1:0] r_data_r;
  logic                   r_err_r;
  logic                   unused_r;

  // Share AR among the slots, registered
  assign ar_free = !ar_valid_r || i_walk_arready;

  clb_mmu_ptw_rr #(
    .NUM(NUM_WALK)
  ) u_read_rr (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(i_read_req & {NUM_WALK{ar_free}}),
    .o_valid(read_valid),
    .o_grant(o_read_grant)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (read_valid) begin
      ar_valid_r <= 1'b1;
    end else if (i_walk_arready) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_valid) begin
      ar_id_r   <= SLOT_W'(onehot_encode(onehot_vec_t'(o_read_grant)));
      ar_addr_r <= '0;
      ar_ns_r   <= 1'b0;
      for (int s = 0; s < NUM_WALK; s++) begin
        if (o_read_grant[s]) begin
          ar_addr_r <= i_read_addr[s];
          ar_ns_r   <= i_read_ns[s];
        end
      end
    end
  end

  assign o_walk_arvalid = i_rst_n && ar_valid_r;
  assign o_walk_arid    = ar_id_r;
  assign o_walk_araddr  = ar_addr_r;
  assign o_walk_arprot  = {1'b0, ar_ns_r, 1'b1};

  // Register every R beat; each slot has at most one read outstanding, so R is never stalled
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r  <= 1'b0;
      r_valid_r <= 1'b0;
    end else begin
      rready_r  <= 1'b1;
      r_valid_r <= i_walk_rvalid && rready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_walk_rvalid && rready_r) begin
      r_id_r   <= i_walk_rid;
      r_data_r <= i_walk_rdata;
      r_err_r  <= i_walk_rresp[1];
    end
  end

  assign o_walk_rready = i_rst_n && rready_r;
  assign o_read_data   = r_data_r;
  assign o_read_err    = r_err_r;

  // Hand the beat to its slot
  always_comb begin
    for (int s = 0; s < NUM_WALK; s++) begin
      o_read_valid[s] = r_valid_r && (r_id_r == SLOT_W'(s));
    end
  end

  // Every walk read is one beat, and only SLVERR and DECERR matter
  assign unused_r = ^{i_walk_rlast, i_walk_rresp[0]};

`ifndef SYNTHESIS
  ar_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_walk_arvalid && !i_walk_arready) |=> (o_walk_arvalid && $stable(
    {o_walk_arid, o_walk_araddr, o_walk_arprot}
  )));
  ar_slot_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_walk_arvalid |-> (32'(o_walk_arid) < NUM_WALK));
  r_single_beat_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_rvalid |-> i_walk_rlast);
  r_slot_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_rvalid |-> (32'(i_walk_rid) < NUM_WALK));
`endif

endmodule
