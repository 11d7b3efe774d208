// Coherence plan of a lookup

module clb_hn_pipe_plan
  import clb_pkg::*;
  import clb_hn_pkg::*;
#(
  parameter int NUM_CPU = 4
) (
  // Request and what the lookup found
  input  hn_req_t   i_req,
  input  logic      i_hit,
  input  sf_entry_t i_entry,

  // Plan, the entry the transaction leaves, and whether it needs an entry of its own
  output hn_plan_t  o_plan,
  output sf_entry_t o_entry,
  output logic      o_write,
  output logic      o_alloc
);

  logic [MAX_CPU-1:0] requester;
  logic [MAX_CPU-1:0] present;
  logic [MAX_CPU-1:0] others;
  logic               uniq;
  logic               kept;
  sf_entry_t          alone;
  sf_entry_t          removed;

  // Only the operation, port and line of the request count
  hn_req_t            unused_req;
  assign unused_req = i_req;

  // Requester, holders and the unique holder
  always_comb begin
    requester = '0;
    for (int c = 0; c < NUM_CPU; c++) begin
      requester[c] = i_req.port.cpu && (i_req.port.idx == PORT_IDX_W'(c));
    end
    present = i_hit ? i_entry.present : '0;
    others  = present & ~requester;
    uniq    = i_hit && i_entry.uniq;
  end

  // Entries left behind: the requester alone and unique, or the requester taken out
  always_comb begin
    alone.tag     = i_req.line[LINE_ADDR_W-1:1];
    alone.valid   = 1'b1;
    alone.uniq    = 1'b1;
    alone.present = requester;

    // An absent requester leaves the entry as it is, because a snoop has already taken its copy
    removed = i_entry;
    if ((present & requester) != '0) begin
      removed.present = i_entry.present & ~requester;
      removed.uniq    = 1'b0;
      if (removed.present == '0) begin
        removed = '0;
      end
    end
  end

  // Plan by request
  always_comb begin
    o_plan        = '0;
    o_plan.snp_op = SNP_NONE;
    o_plan.mrd    = MRD_NONE;
    o_plan.mwr    = MWR_NONE;
    o_plan.rsp    = PRSP_NONE;
    o_plan.state  = CS_I;
    o_entry       = i_entry;
    o_alloc       = 1'b0;
    kept          = 1'b0;
    case (i_req.op)
      HOP_READ_ONCE: begin
        o_plan.snp_op      = SNP_ONCE;
        o_plan.snp_targets = uniq ? present : '0;
        o_plan.rsp         = PRSP_COMP_DATA;
      end
      HOP_READ_NO_SNOOP: begin
        o_plan.rsp = PRSP_COMP_DATA;
        o_plan.ack = i_req.port.cpu;
      end
      HOP_WRITE_UNIQUE_FULL, HOP_WRITE_UNIQUE_PTL: begin
        o_plan.snp_op      = SNP_UNIQUE;
        o_plan.snp_targets = present;
        o_plan.grant       = 1'b1;
        o_plan.mwr         = MWR_DATA;
        o_plan.rsp         = PRSP_COMP;
        o_plan.ack         = 1'b1;
        o_entry            = '0;
      end
      HOP_WRITE_NO_SNOOP: begin
        o_plan.grant = 1'b1;
        o_plan.mwr   = MWR_DATA;
        o_plan.rsp   = PRSP_COMP;
        o_plan.ack   = 1'b1;
      end
      HOP_READ_SHARED: begin
        o_plan.snp_op      = SNP_SHARED;
        o_plan.snp_targets = uniq ? others : '0;
        o_plan.mwr         = MWR_DIRTY;
        o_plan.rsp         = PRSP_COMP_DATA;
        o_plan.state       = (others == '0) ? CS_UC : CS_SC;
        o_plan.ack         = 1'b1;
        o_alloc            = 1'b1;
        o_entry            = alone;
        o_entry.uniq       = others == '0;
        o_entry.present    = present | requester;
      end
      HOP_READ_UNIQUE, HOP_CLEAN_UNIQUE: begin
        o_plan.snp_op       = SNP_UNIQUE;
        o_plan.snp_targets  = others;
        o_plan.rsp          = PRSP_COMP_DATA;
        o_plan.state        = CS_UC;
        o_plan.dirty_unique = 1'b1;
        o_plan.ack          = 1'b1;
        o_alloc             = 1'b1;
        o_entry             = alone;
        kept                = (i_req.op == HOP_CLEAN_UNIQUE) && ((present & requester) != '0);
        // A CleanUnique that kept its copy takes no data; a dirty line is then still written back
        if (kept) begin
          o_plan.rsp          = PRSP_COMP;
          o_plan.mwr          = MWR_DIRTY;
          o_plan.dirty_unique = 1'b0;
        end
      end
      // A WriteBack whose requester is no longer the unique holder expects cancelled data and writes
      // nothing, whatever the flits say
      HOP_WRITE_BACK: begin
        o_plan.grant = 1'b1;
        o_plan.mwr   = (uniq && ((present & requester) != '0)) ? MWR_DATA : MWR_NONE;
        o_plan.rsp   = PRSP_COMP;
        o_entry      = removed;
      end
      HOP_EVICT: begin
        o_plan.rsp = PRSP_COMP;
        o_entry    = removed;
      end
      default: begin
      end
    endcase

    // Read memory at once without snoops, else only when no snoop returned a line
    if (o_plan.rsp == PRSP_COMP_DATA) begin
      o_plan.mrd = (o_plan.snp_targets != '0) ? MRD_NO_SNOOP_DATA : MRD_NOW;
    end
    if (o_plan.snp_targets == '0) begin
      o_plan.snp_op = SNP_NONE;
    end
  end

  // Write a changed entry on a hit, or a new entry for an allocating miss
  assign o_write = i_hit ? (o_entry != i_entry) : o_alloc;

endmodule
