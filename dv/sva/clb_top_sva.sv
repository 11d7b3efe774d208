// Top-level ordering and response checker

module clb_top_sva
  import clb_pkg::*;
  import clb_link_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_RD = 96,
  parameter int NUM_WR = 64,
  parameter int NUM_REGIONS = 32,
  parameter int ACK_BOUND = 4,
  localparam int STRB_W = DATA_W / 8,
  localparam int BEATS_PER_LINE = 512 / DATA_W,
  localparam int NUM_IDS = 1 << ID_W,
  localparam int NUM_TXN = 1 << TXN_ID_W,
  localparam int NUM_DBID = 1 << DBID_W
) (
  input logic                   i_clk,
  input logic                   i_rst_n,
  input logic                   i_awvalid,
  input logic                   o_awready,
  input logic [ID_W-1:0]        i_awid,
  input logic [ADDR_W-1:0]      i_awaddr,
  input logic [LEN_W-1:0]       i_awlen,
  input logic [SIZE_W-1:0]      i_awsize,
  input logic [BURST_W-1:0]     i_awburst,
  input logic [PROT_W-1:0]      i_awprot,
  input logic [USER_W-1:0]      i_awuser,
  input logic                   o_wready,
  input logic                   o_bvalid,
  input logic                   i_bready,
  input logic [ID_W-1:0]        o_bid,
  input logic                   i_arvalid,
  input logic                   o_arready,
  input logic [ID_W-1:0]        i_arid,
  input logic [ADDR_W-1:0]      i_araddr,
  input logic [LEN_W-1:0]       i_arlen,
  input logic [SIZE_W-1:0]      i_arsize,
  input logic [BURST_W-1:0]     i_arburst,
  input logic [PROT_W-1:0]      i_arprot,
  input logic [USER_W-1:0]      i_aruser,
  input logic                   o_rvalid,
  input logic                   i_rready,
  input logic [ID_W-1:0]        o_rid,
  input logic                   o_rlast,
  input logic                   i_psel,
  input logic                   i_penable,
  input logic                   i_pwrite,
  input logic [APB_ADDR_W-1:0]  i_paddr,
  input logic [APB_DATA_W-1:0]  i_pwdata,
  input logic [3:0]             i_pstrb,
  input logic [PROT_W-1:0]      i_pprot,
  input logic                   o_pready,
  input logic [APB_DATA_W-1:0]  o_prdata,
  input logic                   o_pslverr,
  input logic                   o_txreq_valid,
  input txreq_t                 o_txreq,
  input logic                   o_txdat_valid,
  input txdat_t                 o_txdat,
  input logic                   o_txrsp_valid,
  input txrsp_t                 o_txrsp,
  input logic                   i_txrsp_lcrd,
  input logic [RSP_LANES-1:0]   i_rxrsp_valid,
  input rxrsp_t [RSP_LANES-1:0] i_rxrsp,
  input logic [RSP_LANES-1:0]   o_rxrsp_lcrd,
  input logic                   o_rxdat_lcrd
);

  // Register map
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_COMMIT = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h010;
  localparam int REGION_WINDOW = 'h400;
  localparam int REGION_STRIDE = 'h20;
  localparam int REGION_WORDS = 5;

  typedef logic [APB_DATA_W-1:0] region_words_t[NUM_REGIONS][REGION_WORDS];

  typedef struct {
    logic [ID_W-1:0]        id;
    int                     burst;
    logic [LINE_ADDR_W-1:0] line;
    logic [TAG_W-1:0]       tag;
    logic [MASTER_W-1:0]    master;
    logic                   nonsecure;
    bit                     strong_mode;
    bit                     mode_known;
    bit                     fail_known;
    bit                     pass_known;
    bit                     sent;
    bit                     waiting;
    bit                     resent;
    bit                     granted;
    int                     beats;
    bit                     comp;
    bit                     acked;
    int                     wait_cycles;
    bit                     wait_prev;
    logic [TXN_ID_W-1:0]    txn;
    logic [DBID_W-1:0]      dbid;
  } wline_t;

  typedef struct {
    logic [ID_W-1:0]        id;
    logic [LEN_W-1:0]       len;
    logic [LINE_ADDR_W-1:0] lines[$];
    logic [TAG_W-1:0]       tag;
    logic [MASTER_W-1:0]    master;
    logic                   nonsecure;
  } rburst_t;

  // Line addresses of a burst, in the order the splitter visits them
  function automatic void burst_lines(input logic [ADDR_W-1:0] addr, input logic [LEN_W-1:0] len,
                                      input logic [SIZE_W-1:0] size, input logic [BURST_W-1:0] burst,
                                      ref logic [LINE_ADDR_W-1:0] lines[$]);
    logic [ADDR_W-1:0] beat_addr;
    logic [ADDR_W-1:0] step;
    logic [ADDR_W-1:0] total;
    logic [ADDR_W-1:0] lower;
    logic [LINE_ADDR_W-1:0] line;
    step = ADDR_W'(1) << size;
    total = step * (ADDR_W'(len) + 1);
    lower = addr & ~(total - 1);
    beat_addr = addr;
    lines.delete();
    for (int beat = 0; beat <= int'(len); beat++) begin
      line = beat_addr[ADDR_W-1:LINE_OFS_W];
      if ((burst == BURST_FIXED) || (lines.size() == 0) || (lines[$] != line)) lines.push_back(line);
      if (burst == BURST_INCR) beat_addr = (beat_addr & ~(step - 1)) + step;
      else if (burst == BURST_WRAP) beat_addr = lower | (((beat_addr & ~(step - 1)) + step) & (total - 1));
    end
  endfunction

  // Region rules of the specification
  function automatic bit line_passes(input region_words_t table_words, input logic [LINE_ADDR_W-1:0] line,
                                     input logic [MASTER_W-1:0] master, input logic [TAG_W-1:0] tag,
                                     input logic nonsecure, input bit write);
    bit any_hit;
    bit any_fail;
    logic [LINE_ADDR_W:0] base;
    logic [LINE_ADDR_W:0] size;
    logic [APB_DATA_W-1:0] attr;
    any_hit  = 0;
    any_fail = 0;
    for (int n = 0; n < NUM_REGIONS; n++) begin
      base = {1'b0, table_words[n][1][7:0], table_words[n][0][31:6]};
      size = {1'b0, table_words[n][3][7:0], table_words[n][2][31:6]};
      attr = table_words[n][4];
      if (attr[0] && ({1'b0, line} >= base) && ({1'b0, line} < base + size)) begin
        any_hit = 1;
        if (attr[1] && nonsecure) any_fail = 1;
        if (!attr[8+master]) any_fail = 1;
        if (write && (attr[6:4] < tag)) any_fail = 1;
        if (!write && (tag < attr[6:4])) any_fail = 1;
      end
    end
    return any_hit ? !any_fail : (!write || (tag == '0));
  endfunction

  // Register model: shadow, active and the table of a commit in progress
  region_words_t shadow_words;
  region_words_t active_words;
  region_words_t commit_words;
  bit            shadow_strong;
  bit            active_strong;
  bit            commit_strong;
  bit            commit_pending;

  // Outstanding transactions
  wline_t  wlines[$];
  rburst_t rbursts[$];
  int      aw_count;
  int      aw_out[NUM_IDS];
  int      ar_out[NUM_IDS];
  int      r_beats[NUM_IDS];
  int      r_head_len[NUM_IDS];
  int      txrsp_credits;

  // Events found at the clock edge, checked by the assertions below
  bit      req_unmatched_r;
  bit      req_tag_bad_r;
  bit      req_failing_r;
  bit      resend_bad_r;
  bit      dat_bad_r;
  bit      ack_unknown_r;
  bit      ack_order_bad_r;
  bit      ack_late_r;
  bit      r_head_bad_r;
  int      ack_wait_max;

  // APB access phase
  logic apb_access;
  int   region_sel;
  int   region_word;

  assign apb_access  = i_psel && i_penable && o_pready;
  assign region_sel  = (int'(i_paddr) - REGION_WINDOW) / REGION_STRIDE;
  assign region_word = ((int'(i_paddr) - REGION_WINDOW) % REGION_STRIDE) / 4;

  // Finish the model's commit once the bridge shows it is done
  task automatic finish_commit();
    active_words   = commit_words;
    active_strong  = commit_strong;
    commit_pending = 0;
  endtask

  // Find a write line by its transaction
  function automatic int find_txn(input logic [TXN_ID_W-1:0] txn);
    foreach (wlines[n]) begin
      if (wlines[n].sent && !wlines[n].acked && (wlines[n].txn == txn)) return n;
    end
    return -1;
  endfunction

  always @(posedge i_clk) begin
    logic [LINE_ADDR_W-1:0] lines[$];
    wline_t entry;
    rburst_t rentry;
    int hit;
    int ack_hit;
    int b_burst;

    req_unmatched_r <= 0;
    req_tag_bad_r   <= 0;
    req_failing_r   <= 0;
    resend_bad_r    <= 0;
    dat_bad_r       <= 0;
    ack_unknown_r   <= 0;
    ack_order_bad_r <= 0;
    ack_late_r      <= 0;
    r_head_bad_r    <= 0;

    if (!i_rst_n) begin
      foreach (shadow_words[n, w]) begin
        shadow_words[n][w] = '0;
        active_words[n][w] = '0;
        commit_words[n][w] = '0;
      end
      shadow_strong  = 0;
      active_strong  = 0;
      commit_strong  = 0;
      commit_pending = 0;
      wlines.delete();
      rbursts.delete();
      aw_count = 0;
      foreach (aw_out[n]) begin
        aw_out[n]     = 0;
        ar_out[n]     = 0;
        r_beats[n]    = 0;
        r_head_len[n] = 0;
      end
      txrsp_credits = 0;
      ack_wait_max  = 0;
    end else begin
      // Follow the registers through APB
      if (apb_access && !o_pslverr) begin
        if (commit_pending && i_pwrite && ((i_paddr == REG_CTRL) || (int'(i_paddr) >= REGION_WINDOW))) finish_commit();
        if (commit_pending && !i_pwrite && ((i_paddr == REG_COMMIT) || (i_paddr == REG_STATUS)) && !o_prdata[0])
          finish_commit();
        if (i_pwrite && (i_paddr == REG_CTRL) && i_pstrb[0]) shadow_strong = i_pwdata[0];
        if (i_pwrite && (int'(i_paddr) >= REGION_WINDOW) && (region_sel < NUM_REGIONS) && (region_word < REGION_WORDS)) begin
          for (int b = 0; b < 4; b++) begin
            if (i_pstrb[b]) shadow_words[region_sel][region_word][8*b+:8] = i_pwdata[8*b+:8];
          end
        end
        if (i_pwrite && (i_paddr == REG_COMMIT) && i_pstrb[0] && i_pwdata[0] && !commit_pending) begin
          commit_words   = shadow_words;
          commit_strong  = shadow_strong;
          commit_pending = 1;

          // Lines already accepted can be split under either table
          foreach (wlines[n]) begin
            if (line_passes(commit_words, wlines[n].line, wlines[n].master, wlines[n].tag, wlines[n].nonsecure, 1))
              wlines[n].fail_known = 0;
            else wlines[n].pass_known = 0;
            if (commit_strong != wlines[n].strong_mode) wlines[n].mode_known = 0;
          end
        end
      end

      // Accept AW and split it into lines
      if (i_awvalid && o_awready) begin
        burst_lines(i_awaddr, i_awlen, i_awsize, i_awburst, lines);
        foreach (lines[n]) begin
          entry = '{default: 0};
          entry.id         = i_awid;
          entry.burst      = aw_count;
          entry.line       = lines[n];
          entry.tag        = i_awuser[TAG_W-1:0];
          entry.master     = i_awuser[USER_W-1:TAG_W];
          entry.nonsecure  = i_awprot[1];
          entry.strong_mode     = active_strong;
          entry.mode_known = !commit_pending || (commit_strong == active_strong);
          entry.pass_known = line_passes(active_words, entry.line, entry.master, entry.tag, entry.nonsecure, 1);
          entry.fail_known = !entry.pass_known;
          if (commit_pending) begin
            if (line_passes(commit_words, entry.line, entry.master, entry.tag, entry.nonsecure, 1)) entry.fail_known = 0;
            else entry.pass_known = 0;
          end
          wlines.push_back(entry);
        end
        aw_count++;
        aw_out[i_awid]++;
      end

      // Accept AR
      if (i_arvalid && o_arready) begin
        rentry.id        = i_arid;
        rentry.len       = i_arlen;
        rentry.tag       = i_aruser[TAG_W-1:0];
        rentry.master    = i_aruser[USER_W-1:TAG_W];
        rentry.nonsecure = i_arprot[1];
        burst_lines(i_araddr, i_arlen, i_arsize, i_arburst, lines);
        rentry.lines     = lines;
        rbursts.push_back(rentry);
        ar_out[i_arid]++;
      end

      // Home responses, judged before this edge's requests and data, in lane order. The bridge drops a
      // response in the wrong state: a Retry or WriteGrant that comes no later than the edge of its
      // request or re-send, a Retry of a re-send, a second answer, and a Comp that comes no later than
      // the edge of the line's last TXDAT flit. Only those it must take are recorded.
      for (int l = 0; l < RSP_LANES; l++) begin
        if (i_rxrsp_valid[l]) hit = find_txn(i_rxrsp[l].txn_id);
        else hit = -1;
        if ((hit >= 0) && (i_rxrsp[l].kind == RSP_RETRY) && (i_rxrsp[l].cls == CLASS_WRITE)
            && wlines[hit].waiting && !wlines[hit].resent)
          wlines[hit].waiting = 0;
        if ((hit >= 0) && (i_rxrsp[l].kind == RSP_WRITE_GRANT) && wlines[hit].waiting) begin
          wlines[hit].waiting = 0;
          wlines[hit].granted = 1;
          wlines[hit].dbid    = i_rxrsp[l].dbid;
        end
        if ((hit >= 0) && (i_rxrsp[l].kind == RSP_COMP) && wlines[hit].granted && !wlines[hit].comp
            && (wlines[hit].beats == BEATS_PER_LINE))
          wlines[hit].comp = 1;
      end

      // Downstream requests
      if (o_txreq_valid && o_txreq.txn_id[TXN_IDX_W]) begin
        if (o_txreq.allow_retry) begin
          hit = -1;
          foreach (wlines[n]) begin
            if ((hit < 0) && !wlines[n].sent && (wlines[n].line == o_txreq.line) && (wlines[n].master == o_txreq.master)
                && (wlines[n].nonsecure == o_txreq.non_secure) && (wlines[n].tag == o_txreq.tag)) hit = n;
          end
          if (hit < 0) begin
            req_unmatched_r <= 1;
          end else begin
            wlines[hit].sent    = 1;
            wlines[hit].waiting = 1;
            wlines[hit].txn     = o_txreq.txn_id;
            if (wlines[hit].fail_known) req_failing_r <= 1;
          end
        end else begin
          hit = find_txn(o_txreq.txn_id);
          if ((hit < 0) || (wlines[hit].line != o_txreq.line) || (wlines[hit].tag != o_txreq.tag)) begin
            resend_bad_r <= 1;
          end else begin
            wlines[hit].waiting = 1;
            wlines[hit].resent  = 1;
          end
        end
      end
      if (o_txreq_valid && !o_txreq.txn_id[TXN_IDX_W]) begin
        hit = 0;
        foreach (rbursts[n]) begin
          if ((rbursts[n].tag == o_txreq.tag) && (rbursts[n].master == o_txreq.master)
              && (rbursts[n].nonsecure == o_txreq.non_secure)) begin
            foreach (rbursts[n].lines[m]) if (rbursts[n].lines[m] == o_txreq.line) hit = 1;
          end
        end
        if (hit == 0) req_tag_bad_r <= 1;
      end

      // Write data goes only to a granted line
      if (o_txdat_valid) begin
        hit = -1;
        foreach (wlines[n]) begin
          if (wlines[n].granted && !wlines[n].acked && (wlines[n].dbid == o_txdat.dbid)) hit = n;
        end
        if ((hit < 0) || wlines[hit].fail_known) dat_bad_r <= 1;
        if (hit >= 0) wlines[hit].beats++;
      end

      // CompAck order within the chain
      ack_hit = -1;
      if (o_txrsp_valid) begin
        hit = -1;
        foreach (wlines[n]) begin
          if (wlines[n].granted && wlines[n].comp && !wlines[n].acked && (wlines[n].dbid == o_txrsp.dbid)) hit = n;
        end
        if (hit < 0) begin
          ack_unknown_r <= 1;
        end else begin
          if (wlines[hit].mode_known) begin
            for (int n = 0; n < hit; n++) begin
              if ((wlines[hit].strong_mode || (wlines[n].id == wlines[hit].id)) && wlines[n].mode_known && !wlines[n].acked
                  && (wlines[n].sent || wlines[n].pass_known)) ack_order_bad_r <= 1;
            end
          end
          wlines[hit].acked = 1;
          ack_hit = hit;
        end
      end

      // Time from the later of Comp and the elders' CompAcks to its own CompAck. Only cycles with a TXRSP
      // credit count, and not those in which another CompAck is on TXRSP or is taken by the link, one
      // cycle earlier. A cycle is therefore counted one cycle late, once the next TXRSP flit is seen. A
      // failing line's turn after a CompAck falls in the cycle in which that CompAck is on TXRSP.
      for (int n = 0; n < wlines.size(); n++) begin
        bit elders_done;
        elders_done = wlines[n].mode_known;
        for (int m = 0; m < n; m++) begin
          if ((wlines[n].strong_mode || (wlines[m].id == wlines[n].id)) && !wlines[m].acked) elders_done = 0;
        end
        if (wlines[n].wait_prev && !(o_txrsp_valid && (ack_hit != n))) begin
          wlines[n].wait_cycles++;
          if (wlines[n].wait_cycles > ACK_BOUND) ack_late_r <= 1;
          if (wlines[n].wait_cycles > ack_wait_max) ack_wait_max = wlines[n].wait_cycles;
        end
        wlines[n].wait_prev = wlines[n].comp && !wlines[n].acked && elders_done && (txrsp_credits > 0)
                              && !o_txrsp_valid;
      end
      txrsp_credits = txrsp_credits + int'(i_txrsp_lcrd) - int'(o_txrsp_valid);

      // B ends the burst and its lines
      if (o_bvalid && i_bready) begin
        aw_out[o_bid]--;
        b_burst = -1;
        foreach (wlines[n]) if ((b_burst < 0) && (wlines[n].id == o_bid)) b_burst = wlines[n].burst;
        for (int n = wlines.size() - 1; n >= 0; n--) begin
          if (wlines[n].burst == b_burst) wlines.delete(n);
        end
      end

      // R beats of each ID follow its AR order
      if (o_rvalid && i_rready) begin
        hit = -1;
        foreach (rbursts[n]) if ((hit < 0) && (rbursts[n].id == o_rid)) hit = n;
        if (hit < 0) r_head_bad_r <= 1;
        if (o_rlast) begin
          ar_out[o_rid]--;
          r_beats[o_rid] = 0;
          if (hit >= 0) rbursts.delete(hit);
        end else begin
          r_beats[o_rid]++;
        end
      end

      // Length of the oldest read of each ID, for the RLAST check
      for (int n = rbursts.size() - 1; n >= 0; n--) r_head_len[rbursts[n].id] = int'(rbursts[n].len);
    end
  end

  // CompAcks leave in chain order
  ack_order_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !ack_order_bad_r)
    else $error("CompAck sent ahead of an unacknowledged elder of its chain");
  ack_known_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !ack_unknown_r)
    else $error("CompAck for a line without Comp");

  // A failing write sends no request and no data
  fail_no_req_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !req_failing_r)
    else $error("write request for a line that fails the region check");
  fail_no_dat_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !dat_bad_r)
    else $error("TXDAT flit for a line that is not granted or that fails the region check");

  // One response per accepted burst, none for others
  b_accepted_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_bvalid && i_bready) |-> (aw_out[o_bid] > 0))
    else $error("B for ID %0d without an outstanding AW", o_bid);
  r_accepted_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rvalid |-> (ar_out[o_rid] > 0))
    else $error("R for ID %0d without an outstanding AR", o_rid);

  // Read data of one ID in AR order
  r_last_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rvalid && i_rready) |-> (o_rlast == (r_beats[o_rid] == r_head_len[o_rid])))
    else $error("RLAST of ID %0d on beat %0d, oldest AR has %0d beats", o_rid, r_beats[o_rid], r_head_len[o_rid] + 1);
  r_head_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !r_head_bad_r)
    else $error("R beat without an outstanding AR of its ID");

  // Downstream tags equal the tags that were checked
  wr_req_tag_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !req_unmatched_r)
    else $error("write request matches no accepted line with its tag, master and security");
  wr_resend_tag_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !resend_bad_r)
    else $error("re-sent write request differs from its first request");
  rd_req_tag_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !req_tag_bad_r)
    else $error("read request matches no accepted burst with its tag, master and security");

  // CompAck within the bound once Comp and the elders' CompAcks are in
  ack_time_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !ack_late_r)
    else $error("CompAck later than %0d cycles with credit after Comp and the elders' CompAcks", ACK_BOUND);

  // Quiet ports in every reset cycle, the first included
  reset_ready_a : assert property (@(posedge i_clk) !i_rst_n |-> !(o_awready || o_wready || o_arready || o_pready))
    else $error("a ready is high in reset");
  reset_valid_a : assert property (@(posedge i_clk) !i_rst_n |->
    !(o_bvalid || o_rvalid || o_txreq_valid || o_txdat_valid || o_txrsp_valid))
    else $error("BVALID, RVALID or a link valid is high in reset");
  reset_lcrd_a : assert property (@(posedge i_clk) !i_rst_n |-> (o_rxrsp_lcrd == '0) && !o_rxdat_lcrd)
    else $error("a link credit is returned in reset");

  final $display("[sva] longest CompAck wait with credit: %0d cycles", ack_wait_max);

endmodule

bind clb_top clb_top_sva #(
  .DATA_W     (DATA_W),
  .NUM_RD     (NUM_RD),
  .NUM_WR     (NUM_WR),
  .NUM_REGIONS(NUM_REGIONS)
) u_top_sva (.*);
