// MMU walk-end and SYNC checkers

// Walk end bound and walk drain status of the walker
module clb_mmu_ptw_sva
  import clb_mmu_pkg::*;
#(
  parameter int NUM_WALK = 4,
  parameter int END_BOUND = 2 * NUM_WALK + 6,
  parameter int FREE_BOUND = 2 * NUM_WALK + 7,
  localparam int SLOT_W = WALK_ID_W,
  localparam int CNT_W = 8
) (
  input logic                i_clk,
  input logic                i_rst_n,
  input logic                i_gen,
  input logic [1:0]          o_gen_busy,
  input logic                o_done_valid,
  input logic [SLOT_W-1:0]   o_done_slot,
  input logic                i_walk_rvalid,
  input logic                o_walk_rready,
  input logic [SLOT_W-1:0]   i_walk_rid,
  input logic [NUM_WALK-1:0] i_slot_busy,
  input logic [NUM_WALK-1:0] i_slot_read_req,
  input logic [NUM_WALK-1:0] i_slot_start
);

  logic [NUM_WALK-1:0]            armed_r;
  logic [NUM_WALK-1:0]            told_r;
  logic [NUM_WALK-1:0][CNT_W-1:0] wait_r;
  logic [NUM_WALK-1:0]            bcast;
  logic [NUM_WALK-1:0]            end_late;
  logic [NUM_WALK-1:0]            free_late;
  logic [NUM_WALK-1:0]            walk_gen_r;
  logic [1:0]                     held;
  int                             end_max;
  int                             free_max;

  // Count from each slot's R beat until the slot asks for another read or its walk ends
  always_comb begin
    for (int s = 0; s < NUM_WALK; s++) begin
      bcast[s]     = o_done_valid && (o_done_slot == SLOT_W'(s));
      end_late[s]  = armed_r[s] && bcast[s] && (32'(wait_r[s]) > END_BOUND);
      free_late[s] = armed_r[s] && !i_slot_busy[s] && !told_r[s] && (32'(wait_r[s]) > FREE_BOUND);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_WALK; s++) begin
      if (!i_rst_n || i_slot_read_req[s] || !i_slot_busy[s]) begin
        armed_r[s] <= 1'b0;
        told_r[s]  <= 1'b0;
        wait_r[s]  <= '0;
      end else if (i_walk_rvalid && o_walk_rready && (i_walk_rid == SLOT_W'(s))) begin
        armed_r[s] <= 1'b1;
        told_r[s]  <= 1'b0;
        wait_r[s]  <= CNT_W'(1);
      end else if (armed_r[s]) begin
        told_r[s] <= told_r[s] || bcast[s];
        wait_r[s] <= wait_r[s] + CNT_W'(wait_r[s] != '1);
      end
    end
  end

  // Record the longest waits seen
  initial begin
    end_max  = 0;
    free_max = 0;
  end

  always @(posedge i_clk) begin
    for (int s = 0; s < NUM_WALK; s++) begin
      if (i_rst_n && armed_r[s] && bcast[s] && (32'(wait_r[s]) > end_max)) begin
        end_max <= 32'(wait_r[s]);
      end
      if (i_rst_n && armed_r[s] && !i_slot_busy[s] && !told_r[s] && (32'(wait_r[s]) > free_max)) begin
        free_max <= 32'(wait_r[s]);
      end
    end
  end

  // Record the generation of every walk from its start
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_WALK; s++) begin
      if (i_slot_start[s]) begin
        walk_gen_r[s] <= i_gen;
      end
    end
  end

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      held[g] = 1'b0;
      for (int s = 0; s < NUM_WALK; s++) begin
        held[g] = held[g] || (i_slot_busy[s] && (walk_gen_r[s] == 1'(g)));
      end
    end
  end

  walk_end_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) end_late == '0)
    else $error("walk broadcast more than %0d cycles after its last descriptor", END_BOUND);

  walk_free_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) free_late == '0)
    else $error("walk slot freed more than %0d cycles after its last descriptor", FREE_BOUND);

  walk_drain_0_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_gen_busy[0] |-> !held[0])
    else $error("walker reports generation 0 empty with a walk of it in flight");

  walk_drain_1_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_gen_busy[1] |-> !held[1])
    else $error("walker reports generation 1 empty with a walk of it in flight");

  walk_rise_0_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_gen_busy[0]) |-> !$past(i_gen))
    else $error("walker generation 0 turned busy while not current");

  walk_rise_1_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_gen_busy[1]) |-> $past(i_gen))
    else $error("walker generation 1 turned busy while not current");

  final $display("[sva] longest walk end after its last descriptor: %0d cycles, slot free %0d cycles", end_max,
                 free_max);

endmodule

// Drain status of one translation queue
module clb_mmu_req_drain_sva
  import clb_mmu_pkg::*;
#(
  parameter int ID_W = 8,
  localparam int NUM_ID = 1 << ID_W,
  localparam int CNT_W = 9
) (
  input logic            i_clk,
  input logic            i_rst_n,
  input logic            i_avalid,
  input logic            o_aready,
  input logic [ID_W-1:0] i_aid,
  input logic            i_gen,
  input logic [1:0]      o_gen_busy,
  input logic            i_done_valid,
  input logic [ID_W-1:0] i_done_id
);

  // Count bursts per ID and generation from acceptance to the upstream response, oldest first
  logic [NUM_ID-1:0][1:0][CNT_W-1:0] gen_cnt_r;
  logic [1:0]                        gen_left;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_cnt_r <= '0;
    end else begin
      for (int d = 0; d < NUM_ID; d++) begin
        logic older;
        older = (gen_cnt_r[d][!i_gen] != '0) ? !i_gen : i_gen;
        for (int g = 0; g < 2; g++) begin
          gen_cnt_r[d][g] <= gen_cnt_r[d][g] + CNT_W'(i_avalid && o_aready && (i_aid == ID_W'(d)) && (i_gen == 1'(g)))
                                             - CNT_W'(i_done_valid && (i_done_id == ID_W'(d)) && (older == 1'(g)));
        end
      end
    end
  end

  always_comb begin
    gen_left = '0;
    for (int d = 0; d < NUM_ID; d++) begin
      for (int g = 0; g < 2; g++) begin
        gen_left[g] = gen_left[g] || (gen_cnt_r[d][g] != '0);
      end
    end
  end

  queue_drain_0_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_gen_busy[0] |-> !gen_left[0])
    else $error("translation queue reports generation 0 empty with a burst of it outstanding");

  queue_drain_1_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_gen_busy[1] |-> !gen_left[1])
    else $error("translation queue reports generation 1 empty with a burst of it outstanding");

  queue_rise_0_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_gen_busy[0]) |-> !$past(i_gen))
    else $error("translation queue generation 0 turned busy while not current");

  queue_rise_1_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_gen_busy[1]) |-> $past(i_gen))
    else $error("translation queue generation 1 turned busy while not current");

endmodule

// SYNC state of the registers
module clb_mmu_sync_sva
  import clb_mmu_pkg::*;
(
  input logic                  i_clk,
  input logic                  i_rst_n,
  input logic                  i_psel,
  input logic                  i_penable,
  input logic                  i_pwrite,
  input logic [APB_ADDR_W-1:0] i_paddr,
  input logic                  o_pready,
  input logic [APB_DATA_W-1:0] o_prdata,
  input logic                  o_pslverr,
  input logic                  o_gen,
  input logic [1:0]            i_gen_busy,
  input logic                  i_active,
  input logic                  i_pending
);

  logic       access;
  logic       sync_write;
  logic       status_read;
  logic [1:0] owe_r;

  assign access      = i_psel && i_penable && o_pready;
  assign sync_write  = access && i_pwrite && !o_pslverr && ({i_paddr[APB_ADDR_W-1:2], 2'b00} == REG_SYNC);
  assign status_read = access && !i_pwrite && ({i_paddr[APB_ADDR_W-1:2], 2'b00} == REG_SYNC_STATUS);

  // Owe a drain report for the generation current at each SYNC write, counted once it is not current
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owe_r <= '0;
    end else begin
      for (int g = 0; g < 2; g++) begin
        owe_r[g] <= (owe_r[g] && !(!i_gen_busy[g] && (o_gen != 1'(g)))) || (sync_write && (o_gen == 1'(g)));
      end
    end
  end

  sync_status_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    status_read && !o_prdata[0] |-> (owe_r == '0))
    else $error("SYNC_STATUS.ACTIVE reads 0 before every older generation drained");

  sync_idle_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_active |-> (owe_r == '0))
    else $error("SYNC inactive before every older generation drained");

  sync_flip_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_gen != $past(o_gen)) |-> !owe_r[o_gen])
    else $error("generation flipped to one that has not drained");

  sync_pending_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pending |-> owe_r[o_gen])
    else $error("pending SYNC lost");

endmodule

// Bind to the RTL only, because a gate-level netlist has no units to reach into
`ifndef CLB_NETLIST
bind clb_mmu_ptw clb_mmu_ptw_sva #(
  .NUM_WALK(NUM_WALK)
) u_ptw_sva (
  .i_slot_busy    (slot_busy),
  .i_slot_read_req(slot_read_req),
  .i_slot_start   (slot_start),
  .*
);

bind clb_mmu_req clb_mmu_req_drain_sva #(
  .ID_W(ID_W)
) u_req_drain_sva (.*);

bind clb_mmu_regs clb_mmu_sync_sva u_sync_sva (
  .i_active (active_r),
  .i_pending(pending_r),
  .*
);
`endif
