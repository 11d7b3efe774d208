// Translation queue ID table

module clb_mmu_req_idt #(
  parameter int ID_W = 8,
  parameter int NUM_Q = 16,
  parameter int NUM_IDT = 16,
  parameter int CNT_W = 8
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,

  // Queue entries, with the pairs that share an ID
  input  logic [NUM_Q-1:0]            i_entry_valid,
  input  logic [NUM_Q-1:0][ID_W-1:0]  i_entry_id,
  input  logic [NUM_Q-1:0]            i_entry_gen,
  input  logic [NUM_Q-1:0][NUM_Q-1:0] i_entry_same,

  // New queue entry, with the entries that already hold its ID
  input  logic [NUM_Q-1:0]            i_alloc,
  input  logic [ID_W-1:0]             i_alloc_id,
  input  logic [NUM_Q-1:0]            i_alloc_same,

  // Per queue entry checks
  input  logic                       i_err_waiting,
  output logic [NUM_Q-1:0]           o_issue_ok,
  output logic [NUM_Q-1:0]           o_idle,
  output logic                       o_err_ok,

  // Burst issued downstream
  input  logic                       i_issue_valid,
  input  logic [NUM_Q-1:0]           i_issue_sel,
  input  logic [ID_W-1:0]            i_issue_id,

  // Write withdrawn before its AW was presented
  input  logic                       i_cancel_valid,
  input  logic [NUM_Q-1:0]           i_cancel_sel,
  input  logic                       i_cancel_gen,

  // Faulting burst handed to the local responses
  input  logic                       i_err_valid,
  input  logic [NUM_Q-1:0]           i_err_sel,
  input  logic [ID_W-1:0]            i_err_id,
  input  logic                       i_err_gen,

  // Upstream response sent
  input  logic                       i_done_valid,
  input  logic [ID_W-1:0]            i_done_id,

  input  logic                       i_gen,
  output logic [1:0]                 o_gen_busy
);

  localparam int NUM_GEN = 2;
  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  logic [NUM_IDT-1:0]                           valid_r;
  logic [NUM_IDT-1:0][ID_W-1:0]                 id_r;
  logic [NUM_IDT-1:0]                           err_r;
  logic [NUM_IDT-1:0][NUM_GEN-1:0][CNT_W-1:0]   cnt_r;

  logic [NUM_IDT-1:0]                           valid_nxt;
  logic [NUM_IDT-1:0][ID_W-1:0]                 id_nxt;
  logic [NUM_IDT-1:0]                           err_nxt;
  logic [NUM_IDT-1:0][NUM_GEN-1:0][CNT_W-1:0]   cnt_nxt;
  logic [NUM_IDT-1:0][NUM_GEN-1:0][CNT_W-1:0]   cnt_up;
  logic [NUM_IDT-1:0][NUM_GEN-1:0][CNT_W-1:0]   cnt_down;
  logic [NUM_IDT-1:0][NUM_GEN-1:0][CNT_W-1:0]   cnt_down2;
  logic [NUM_IDT-1:0][CNT_W:0]                  total;
  logic [NUM_IDT-1:0]                           cancel_hit;
  logic [NUM_Q-1:0][NUM_IDT-1:0]                hit_r;
  logic [NUM_Q-1:0][NUM_IDT-1:0]                hit_nxt;
  logic [NUM_IDT-1:0]                           alloc_hit;
  logic [NUM_Q-1:0]                             issue_match;
  logic [NUM_Q-1:0]                             err_match;
  logic [NUM_GEN-1:0][NUM_IDT-1:0][NUM_Q-1:0]   target;
  logic [NUM_IDT-1:0][NUM_GEN-1:0]              issue_inc;

  logic [NUM_Q-1:0][NUM_IDT-1:0]                entry_hit;
  logic [NUM_GEN-1:0][NUM_IDT-1:0]              room;
  logic [NUM_IDT-1:0][NUM_GEN-1:0]              nonzero;
  logic [NUM_IDT-1:0]                           free;
  logic [NUM_IDT-1:0]                           free_lo;
  logic [NUM_IDT-1:0]                           free_hi;
  logic                                         one_free;
  logic                                         two_free;
  logic                                         new_ok;
  logic                                         err_waiting_r;
  logic [NUM_IDT-1:0]                           inc_any;
  logic [NUM_IDT-1:0]                           issue_hit;
  logic                                         issue_new;
  logic [NUM_IDT-1:0]                           issue_alloc;
  logic [NUM_IDT-1:0]                           err_alloc;
  logic [NUM_IDT-1:0]                           done_hit;

  // Lowest and highest set bit of a vector
  function automatic logic [NUM_IDT-1:0] lowest(input logic [NUM_IDT-1:0] vec);
    return vec & (~vec + 1'b1);
  endfunction

  function automatic logic [NUM_IDT-1:0] highest(input logic [NUM_IDT-1:0] vec);
    logic [NUM_IDT-1:0] pick;
    logic               found;
    found = 1'b0;
    for (int k = NUM_IDT - 1; k >= 0; k--) begin
      pick[k] = vec[k] && !found;
      found   = found || vec[k];
    end
    return pick;
  endfunction

  // Queue entries against the table, kept in flops so that no ID compare sits before the issue. A
  // freed entry's column is left as it was and masked here, which keeps the frees off its update.
  always_comb begin
    for (int q = 0; q < NUM_Q; q++) begin
      entry_hit[q] = hit_r[q] & valid_r;
    end
  end

  // Match the done ID
  always_comb begin
    for (int k = 0; k < NUM_IDT; k++) begin
      done_hit[k] = i_done_valid && valid_r[k] && (id_r[k] == i_done_id);
      for (int g = 0; g < NUM_GEN; g++) begin
        nonzero[k][g] = (cnt_r[k][g] != '0);
        room[g][k]    = !err_r[k] && (cnt_r[k][g] != CNT_MAX);
      end
    end
  end

  // Keep a free entry for a fault that waited last cycle. A new ID then needs two, and a fault
  // that was not yet waiting needs two, so the two never take the last entry together.
  assign free     = ~valid_r;
  assign free_lo  = lowest(free);
  assign free_hi  = highest(free);
  assign one_free = |free;
  assign two_free = (free & (free - 1'b1)) != '0;
  assign new_ok   = err_waiting_r ? two_free : one_free;
  assign o_err_ok = err_waiting_r ? one_free : two_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_waiting_r <= 1'b0;
    end else begin
      err_waiting_r <= i_err_waiting;
    end
  end

  // Per entry room for one more burst
  always_comb begin
    for (int q = 0; q < NUM_Q; q++) begin
      o_idle[q]     = !(|entry_hit[q]);
      o_issue_ok[q] = o_idle[q] ? new_ok : |(entry_hit[q] & room[i_entry_gen[q]]);
    end
  end

  // Route the issue to its entry or a new one at the top, and a fault to a new one at the bottom.
  // Each queue entry's target and generation are decoded ahead of the pick, so the pick reaches
  // the counts through one AND-OR.
  always_comb begin
    for (int q = 0; q < NUM_Q; q++) begin
      for (int k = 0; k < NUM_IDT; k++) begin
        for (int g = 0; g < NUM_GEN; g++) begin
          target[g][k][q] = (o_idle[q] ? free_hi[k] : entry_hit[q][k]) && (i_entry_gen[q] == 1'(g));
        end
      end
    end
    for (int k = 0; k < NUM_IDT; k++) begin
      for (int g = 0; g < NUM_GEN; g++) begin
        issue_inc[k][g] = i_issue_valid && (|(i_issue_sel & target[g][k]));
      end
    end
    issue_hit = '0;
    for (int q = 0; q < NUM_Q; q++) begin
      issue_hit = issue_hit | (entry_hit[q] & {NUM_IDT{i_issue_sel[q]}});
    end
    issue_new  = !(|issue_hit);
    cancel_hit = '0;
    for (int q = 0; q < NUM_Q; q++) begin
      cancel_hit = cancel_hit | (entry_hit[q] & {NUM_IDT{i_cancel_valid && i_cancel_sel[q]}});
    end
    issue_alloc = (i_issue_valid && issue_new) ? free_hi : '0;
    err_alloc   = i_err_valid ? free_lo : '0;
  end

  // Step the counts ahead of the late selects
  always_comb begin
    for (int k = 0; k < NUM_IDT; k++) begin
      for (int g = 0; g < NUM_GEN; g++) begin
        cnt_up[k][g]    = cnt_r[k][g] + 1'b1;
        cnt_down[k][g]  = cnt_r[k][g] - 1'b1;
        cnt_down2[k][g] = cnt_r[k][g] - CNT_W'(2);
      end
      total[k] = cnt_r[k][0] + cnt_r[k][1];
    end
  end

  // Count bursts in and out, oldest generation first on a done
  always_comb begin
    for (int k = 0; k < NUM_IDT; k++) begin
      logic                 dec_gen;
      logic [NUM_GEN-1:0]   inc;
      logic [NUM_GEN-1:0]   dec;
      logic [NUM_GEN-1:0]   cancel_dec;
      dec_gen    = nonzero[k][!i_gen] ? !i_gen : i_gen;
      id_nxt[k]  = id_r[k];
      err_nxt[k] = err_r[k];
      for (int g = 0; g < NUM_GEN; g++) begin
        inc[g]        = issue_inc[k][g] || (err_alloc[k] && (i_err_gen == 1'(g)));
        dec[g]        = done_hit[k] && (dec_gen == 1'(g));
        cancel_dec[g] = cancel_hit[k] && (i_cancel_gen == 1'(g));
        cnt_nxt[k][g] = cnt_r[k][g];
        if (inc[g] && !dec[g]) begin
          cnt_nxt[k][g] = cnt_up[k][g];
        end else if (dec[g] && cancel_dec[g]) begin
          cnt_nxt[k][g] = cnt_down2[k][g];
        end else if ((dec[g] || cancel_dec[g]) && !inc[g]) begin
          cnt_nxt[k][g] = cnt_down[k][g];
        end
      end
      inc_any[k] = |inc;
      if (issue_alloc[k]) begin
        id_nxt[k]  = i_issue_id;
        err_nxt[k] = 1'b0;
      end
      if (err_alloc[k]) begin
        id_nxt[k]  = i_err_id;
        err_nxt[k] = 1'b1;
      end
    end
  end

  // An entry frees when its last bursts are counted out with none counted in, which keeps the
  // adders off the path to its valid bit
  always_comb begin
    for (int k = 0; k < NUM_IDT; k++) begin
      logic empties;
      empties = ((done_hit[k] != cancel_hit[k]) && (total[k] == (CNT_W + 1)'(1)))
             || (done_hit[k] && cancel_hit[k] && (total[k] == (CNT_W + 1)'(2)));
      valid_nxt[k] = inc_any[k] || (valid_r[k] && !empties);
    end
  end

  // Follow each table entry's ID into the queue. A new table entry matches the entries that share
  // its ID with the issuing or faulting entry, and a new queue entry compares its ID once.
  always_comb begin
    for (int q = 0; q < NUM_Q; q++) begin
      issue_match[q] = i_issue_sel[q] || (|(i_issue_sel & i_entry_same[q]));
      err_match[q]   = i_err_sel[q] || (|(i_err_sel & i_entry_same[q]));
    end
    for (int k = 0; k < NUM_IDT; k++) begin
      alloc_hit[k] = issue_alloc[k] ? (|(i_issue_sel & i_alloc_same))
                   : err_alloc[k] ? (|(i_err_sel & i_alloc_same))
                   : (valid_r[k] && (id_r[k] == i_alloc_id));
    end
    for (int q = 0; q < NUM_Q; q++) begin
      for (int k = 0; k < NUM_IDT; k++) begin
        if (i_alloc[q]) begin
          hit_nxt[q][k] = alloc_hit[k];
        end else if (issue_alloc[k]) begin
          hit_nxt[q][k] = issue_match[q];
        end else if (err_alloc[k]) begin
          hit_nxt[q][k] = err_match[q];
        end else begin
          hit_nxt[q][k] = hit_r[q][k];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= '0;
    end else begin
      hit_r <= hit_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      id_r    <= '0;
      err_r   <= '0;
      cnt_r   <= '0;
    end else begin
      valid_r <= valid_nxt;
      id_r    <= id_nxt;
      err_r   <= err_nxt;
      cnt_r   <= cnt_nxt;
    end
  end

  // Generations still counted
  always_comb begin
    o_gen_busy = '0;
    for (int k = 0; k < NUM_IDT; k++) begin
      o_gen_busy = o_gen_busy | nonzero[k];
    end
  end

`ifndef SYNTHESIS
  logic               hits_exact;
  logic               ids_unique;
  logic               counts_clean;
  logic [NUM_IDT-1:0] err_id_hit;
  logic               cancel_counted;

  // Entries already holding the faulting ID, and the count of a withdrawn write
  always_comb begin
    cancel_counted = 1'b0;
    for (int k = 0; k < NUM_IDT; k++) begin
      err_id_hit[k]  = valid_r[k] && (id_r[k] == i_err_id);
      cancel_counted = cancel_counted || (cancel_hit[k] && nonzero[k][i_cancel_gen]);
    end
  end

  // Valid entries hold distinct IDs, free entries hold no count
  always_comb begin
    ids_unique   = 1'b1;
    counts_clean = 1'b1;
    for (int a = 0; a < NUM_IDT; a++) begin
      if (valid_r[a] != (|nonzero[a])) begin
        counts_clean = 1'b0;
      end
      if (err_r[a] && valid_r[a] && ((cnt_r[a][0] + cnt_r[a][1]) != CNT_W'(1))) begin
        counts_clean = 1'b0;
      end
      for (int b = a + 1; b < NUM_IDT; b++) begin
        if (valid_r[a] && valid_r[b] && (id_r[a] == id_r[b])) begin
          ids_unique = 1'b0;
        end
      end
    end
  end

  // The kept matches equal a fresh compare for every valid queue entry
  always_comb begin
    hits_exact = 1'b1;
    for (int q = 0; q < NUM_Q; q++) begin
      for (int k = 0; k < NUM_IDT; k++) begin
        if (i_entry_valid[q] && (entry_hit[q][k] != (valid_r[k] && (id_r[k] == i_entry_id[q])))) begin
          hits_exact = 1'b0;
        end
      end
    end
  end

  // verilog_format: off
  hits_exact_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hits_exact);

  ids_unique_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ids_unique);

  counts_clean_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    counts_clean);

  // A done always finds its ID, and never in an empty generation pair
  done_hit_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done_valid |-> $onehot(done_hit));

  // Issues only where the checks allowed them
  issue_ok_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue_valid |-> $onehot(i_issue_sel) && |(i_issue_sel & o_issue_ok));

  // A withdrawn write was counted, and never meets an issue or a fault
  cancel_hit_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cancel_valid |-> $onehot(cancel_hit) && cancel_counted && !i_issue_valid && !i_err_valid);

  issue_hit_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue_valid |-> $onehot0(issue_hit));

  err_free_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_err_valid |-> o_err_ok && i_err_waiting);

  err_new_id_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_err_valid |-> !(|err_id_hit));

  // A fault and a new ID never take the same entry
  alloc_apart_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (issue_alloc & err_alloc) == '0);

  alloc_free_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((issue_alloc | err_alloc) & valid_r) == '0);

  // No issue of an ID whose fault response is still pending
  issue_err_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue_valid |-> !(|(issue_hit & err_r)));
  // verilog_format: on
`endif

endmodule
