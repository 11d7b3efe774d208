// Data buffer source staging

module clb_hn_dbuf_src
  import clb_pkg::*;
  import clb_link_pkg::*;
  import clb_hn_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_HT = 128,
  // Beats of different lines may interleave (memory R)
  parameter bit INTERLEAVE = 1'b0,
  localparam int STRB_W = DATA_W / 8,
  localparam int BEATS = LINE_W / DATA_W
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // Beats in
  input  logic                   i_in_valid,
  output logic                   o_in_ready,
  input  hn_beat_t               i_in,
  input  logic [DATA_W-1:0]      i_in_data,
  input  logic [STRB_W-1:0]      i_in_be,
  input  logic [NUM_HT-1:0]      i_clear,

  // Byte mask summary of the pending line
  input  logic                   i_mask_any,
  input  logic                   i_mask_all,

  // Pending line write toward its bank
  output logic                   o_req_valid,
  output logic [HT_IDX_W-1:0]    o_req_htid,
  output logic                   o_req_read,
  output logic                   o_req_fill,
  output logic                   o_req_final,
  output logic [LINE_W-1:0]      o_req_data,
  output logic [LINE_STRB_W-1:0] o_req_be,
  input  logic                   i_complete,

  // Line written
  output logic                   o_done_valid,
  output hn_beat_t               o_done
);

  // Staging
  logic                   stg_valid_r;
  logic                   stg_complete_r;
  logic [HT_IDX_W-1:0]    stg_htid_r;
  hn_beat_t               stg_hdr_r;
  logic                   stg_err_r;
  logic [LINE_W-1:0]      stg_data_r;
  logic [LINE_STRB_W-1:0] stg_be_r;

  // Pending write
  logic                   pend_valid_r;
  logic                   pend_final_r;
  logic                   pend_fill_r;
  logic                   pend_none_r;
  logic                   pend_full_r;
  hn_beat_t               pend_hdr_r;
  logic [LINE_W-1:0]      pend_data_r;
  logic [LINE_STRB_W-1:0] pend_be_r;

  logic                   done_valid_r;
  hn_beat_t               done_r;

  logic                   in_fire;
  logic                   switch_line;
  logic                   move_with_beat;
  logic                   move_staging;
  logic                   stg_fresh;
  logic                   stg_cut;
  logic                   carry_err;
  logic                   pend_skip;
  logic                   pend_leave;
  logic [LINE_W-1:0]      beat_data;
  logic [LINE_STRB_W-1:0] beat_bytes;
  logic [LINE_W-1:0]      base_data;
  logic [LINE_STRB_W-1:0] base_be;
  logic [LINE_W-1:0]      with_data;
  logic [LINE_STRB_W-1:0] with_be;
  logic                   base_err;
  logic [LINE_STRB_W-1:0] load_be;
  hn_beat_t               load_hdr;

  // Take a beat while staging or the pending write is free
  assign o_in_ready = i_rst_n && (!pend_valid_r || !stg_valid_r);
  assign in_fire    = i_in_valid && o_in_ready;
  assign switch_line = stg_valid_r && (i_in.htid != stg_htid_r);

  // Hand the staging to the pending write: a whole line, or a partial memory line when another
  // line's beat arrives first
  assign move_staging   = !pend_valid_r && (stg_complete_r || (INTERLEAVE && in_fire && switch_line));
  assign move_with_beat = !pend_valid_r && !stg_complete_r && in_fire && !switch_line && i_in.last;

  // Drop a partial port line when a beat 0 arrives, because the port took that beat only after its
  // tracker stopped waiting for the rest of the line
  assign stg_cut   = !INTERLEAVE && stg_valid_r && !stg_complete_r && (i_in.beat == '0);
  assign stg_fresh = move_staging || !stg_valid_r || stg_cut;

  // Place the beat in the line; a cancelled beat enables no byte
  always_comb begin
    beat_data  = '0;
    beat_bytes = '0;
    for (int b = 0; b < BEATS; b++) begin
      if (i_in.beat == BEAT_NUM_W'(b)) begin
        beat_data[b*DATA_W+:DATA_W] = i_in_data;
        if (!i_in.cancel) begin
          beat_bytes[b*STRB_W+:STRB_W] = i_in.own ? i_in_be : '1;
        end
      end
    end
  end

  // Merge the beat over the staging
  assign base_data = stg_data_r;
  assign base_be   = stg_fresh ? '0 : stg_be_r;
  assign base_err  = !stg_fresh && stg_err_r;

  always_comb begin
    with_data = base_data;
    for (int b = 0; b < BEATS; b++) begin
      if (i_in.beat == BEAT_NUM_W'(b)) begin
        with_data[b*DATA_W+:DATA_W] = beat_data[b*DATA_W+:DATA_W];
      end
    end
  end

  assign with_be = base_be | beat_bytes;

  // Error of a partial line written earlier
  if (INTERLEAVE) begin : g_carry
    localparam int IDX_W = $clog2(NUM_HT);

    logic [NUM_HT-1:0] carry_r;
    logic [NUM_HT-1:0] carry_set;
    logic [NUM_HT-1:0] carry_clr;
    logic [IDX_W-1:0]  stg_idx;
    logic [IDX_W-1:0]  in_idx;

    assign stg_idx   = stg_htid_r[IDX_W-1:0];
    assign in_idx    = i_in.htid[IDX_W-1:0];
    assign carry_err = move_staging ? carry_r[stg_idx] : carry_r[in_idx];

    always_comb begin
      carry_set = '0;
      carry_clr = i_clear;
      if (move_staging && !stg_complete_r && stg_err_r) begin
        carry_set[stg_idx] = 1'b1;
      end
      if (move_staging && stg_complete_r) begin
        carry_clr[stg_idx] = 1'b1;
      end
      if (move_with_beat) begin
        carry_clr[in_idx] = 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        carry_r <= '0;
      end else begin
        carry_r <= (carry_r & ~carry_clr) | carry_set;
      end
    end
  end else begin : g_no_carry
    assign carry_err = 1'b0;
  end

  // Staging
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stg_valid_r    <= 1'b0;
      stg_complete_r <= 1'b0;
    end else if (in_fire && !move_with_beat) begin
      stg_valid_r    <= 1'b1;
      stg_complete_r <= i_in.last;
    end else if (move_staging || move_with_beat) begin
      stg_valid_r    <= 1'b0;
      stg_complete_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_fire && !move_with_beat) begin
      stg_htid_r <= i_in.htid;
      stg_hdr_r  <= i_in;
      stg_err_r  <= base_err || i_in.err;
      stg_data_r <= with_data;
      stg_be_r   <= with_be;
    end
  end

  // Pending write
  assign load_be = move_with_beat ? with_be : stg_be_r;

  always_comb begin
    load_hdr     = move_with_beat ? i_in : stg_hdr_r;
    load_hdr.err = carry_err || (move_with_beat ? (base_err || i_in.err) : stg_err_r);
  end

  assign pend_skip  = pend_valid_r && (pend_none_r || (pend_fill_r && i_mask_all));
  assign pend_leave = pend_skip || i_complete;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
    end else if (move_staging || move_with_beat) begin
      pend_valid_r <= 1'b1;
    end else if (pend_leave) begin
      pend_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (move_staging || move_with_beat) begin
      pend_final_r <= move_with_beat || stg_complete_r;
      pend_fill_r  <= move_with_beat ? !i_in.own : !stg_hdr_r.own;
      pend_none_r  <= load_be == '0;
      pend_full_r  <= &load_be;
      pend_data_r  <= move_with_beat ? with_data : stg_data_r;
      pend_be_r    <= load_be;
      pend_hdr_r   <= load_hdr;
    end
  end

  // Ask for a read first when bytes outside the write must be kept
  assign o_req_valid = pend_valid_r && !pend_skip;
  assign o_req_htid  = pend_hdr_r.htid;
  assign o_req_read  = i_mask_any && (pend_fill_r || !pend_full_r);
  assign o_req_fill  = pend_fill_r;
  assign o_req_final = pend_final_r;
  assign o_req_data  = pend_data_r;
  assign o_req_be    = pend_be_r;

  // Report the line once written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= pend_leave && pend_final_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pend_leave) begin
      done_r <= pend_hdr_r;
    end
  end

  assign o_done_valid = done_valid_r;
  assign o_done       = done_r;

  // verilog_format: off
`ifndef SYNTHESIS
  in_hold_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_in_valid && !o_in_ready |=> i_in_valid && $stable(i_in) && $stable(i_in_data) && $stable(i_in_be));
  in_beat_range_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_in_valid |-> (32'(i_in.beat) < BEATS));
  in_htid_range_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_in_valid |-> (32'(i_in.htid) < NUM_HT));
  in_order_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_fire && !INTERLEAVE && !stg_complete_r && switch_line |-> (i_in.beat == '0));
  port_line_whole_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid |-> (INTERLEAVE || o_req_final));
  complete_pending_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_complete |-> o_req_valid);
  leave_frees_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pend_leave |=> !pend_valid_r);
  move_room_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (move_staging || move_with_beat) |-> !pend_valid_r);
  complete_waits_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stg_complete_r |-> stg_valid_r);
  done_last_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done_valid |-> o_done.last);
`endif
  // verilog_format: on

endmodule
