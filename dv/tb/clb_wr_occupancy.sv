// Write tracker occupancy by state

module clb_wr_occupancy
  import clb_link_pkg::*;
#(
  parameter int NUM_WR = 64
) (
  input  logic              i_clk,
  input  logic              i_rst_n,

  // Tracker state, read by hierarchy
  input  logic [NUM_WR-1:0] i_valid,
  input  logic [NUM_WR-1:0] i_checked,
  input  logic [NUM_WR-1:0] i_pass,
  input  logic [NUM_WR-1:0] i_data,
  input  logic [NUM_WR-1:0] i_elder_sent,
  input  logic [NUM_WR-1:0] i_hold,
  input  logic [NUM_WR-1:0] i_sent,
  input  logic [NUM_WR-1:0] i_retried,
  input  logic [NUM_WR-1:0] i_granted,
  input  logic [NUM_WR-1:0] i_comp,
  input  logic [NUM_WR-1:0] i_elder_done,
  input  logic [NUM_WR-1:0] i_done,
  input  logic [DBID_W-1:0] i_dbid [NUM_WR],

  // Data flits on the link
  input  logic              i_txdat_valid,
  input  txdat_t            i_txdat
);

  typedef enum int {
    ST_CHECK,
    ST_DATA,
    ST_ELDER_SEND,
    ST_SEND,
    ST_GRANT,
    ST_RETRY,
    ST_DATA_SEND,
    ST_COMP,
    ST_ELDER_ACK,
    ST_ACK,
    ST_FAILED,
    ST_FREE,
    NUM_STATES
  } occ_state_e;

  bit                on;
  longint            cycles;
  longint            lines_done;
  longint            allocs;
  longint            in_state[NUM_STATES];
  logic [NUM_WR-1:0] data_sent;
  logic [NUM_WR-1:0] valid_q;

  function automatic string state_name(int s);
    case (s)
      ST_CHECK:      return "waiting for check";
      ST_DATA:       return "waiting for data";
      ST_ELDER_SEND: return "waiting for elder send or hold";
      ST_SEND:       return "eligible, request not sent";
      ST_GRANT:      return "waiting for grant";
      ST_RETRY:      return "retried, waiting for credit";
      ST_DATA_SEND:  return "data send";
      ST_COMP:       return "waiting for Comp";
      ST_ELDER_ACK:  return "waiting for elder CompAck";
      ST_ACK:        return "CompAck ready, not sent";
      ST_FAILED:     return "failed line";
      ST_FREE:       return "free to reallocation";
      default:       return "?";
    endcase
  endfunction

  function automatic int classify(int i);
    if (!i_valid[i]) return ST_FREE;
    if (!i_checked[i]) return ST_CHECK;
    if (!i_pass[i]) return ST_FAILED;
    if (!i_data[i]) return ST_DATA;
    if (!i_elder_sent[i] || i_hold[i]) return ST_ELDER_SEND;
    if (!i_sent[i]) return ST_SEND;
    if (i_retried[i]) return ST_RETRY;
    if (!i_granted[i]) return ST_GRANT;
    if (!data_sent[i]) return ST_DATA_SEND;
    if (!i_comp[i]) return ST_COMP;
    if (!i_elder_done[i]) return ST_ELDER_ACK;
    return ST_ACK;
  endfunction

  function automatic void start();
    on = 1;
    cycles = 0;
    lines_done = 0;
    allocs = 0;
    foreach (in_state[s]) in_state[s] = 0;
  endfunction

  function automatic void stop();
    on = 0;
  endfunction

  // Print the mean of each state per line and in trackers
  function automatic void report();
    real total;
    total = 0.0;
    $display("OCC write tracker occupancy over %0d cycles, %0d lines done, %0d allocated", cycles, lines_done,
             allocs);
    $display("OCC %-32s %10s %10s", "state", "cycles/line", "trackers");
    for (int s = 0; s < NUM_STATES; s++) begin
      real per_line;
      per_line = (lines_done > 0) ? real'(in_state[s]) / real'(lines_done) : 0.0;
      if (s != ST_FREE) total += per_line;
      $display("OCC %-32s %10.2f %10.2f", state_name(s), per_line,
               (cycles > 0) ? real'(in_state[s]) / real'(cycles) : 0.0);
    end
    $display("OCC %-32s %10.2f", "allocation to CompAck", total);
  endfunction

  // Mark the line whose last data flit leaves
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_sent = '0;
      valid_q = '0;
    end else begin
      for (int i = 0; i < NUM_WR; i++) begin
        if (i_valid[i] && !valid_q[i]) data_sent[i] = 1'b0;
      end
      if (on) begin
        cycles++;
        for (int i = 0; i < NUM_WR; i++) begin
          in_state[classify(i)]++;
          if (i_done[i]) lines_done++;
          if (i_valid[i] && !valid_q[i]) allocs++;
        end
      end
      if (i_txdat_valid && i_txdat.last) begin
        for (int i = 0; i < NUM_WR; i++) begin
          if (i_valid[i] && i_granted[i] && !data_sent[i] && (i_dbid[i] == i_txdat.dbid)) data_sent[i] = 1'b1;
        end
      end
      valid_q = i_valid;
    end
  end

endmodule
