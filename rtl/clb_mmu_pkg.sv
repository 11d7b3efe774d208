// System MMU types and fixed widths

package clb_mmu_pkg;

  // Address geometry
  localparam int VA_W = 48;
  localparam int PA_W = 40;
  localparam int IPA_W = 40;
  localparam int PAGE_OFS_W = 12;
  localparam int VPN_W = VA_W - PAGE_OFS_W;
  localparam int PPN_W = PA_W - PAGE_OFS_W;
  localparam int LEVEL_BITS = 9;

  // AXI fields other than ID and data
  localparam int LEN_W = 8;
  localparam int SIZE_W = 3;
  localparam int BURST_W = 2;
  localparam int PROT_W = 3;
  localparam int RESP_W = 2;
  localparam int USER_W = 6;

  // AxUSER carries the stream (master) number above the tag
  localparam int TAG_W = 3;
  localparam int STREAM_W = 3;
  localparam int NUM_STREAMS = 1 << STREAM_W;

  // Contexts, indexed by a fixed-width number in every build
  localparam int CTX_W = 3;
  localparam int MAX_CTX = 1 << CTX_W;

  // Walk port
  localparam int WALK_DATA_W = 64;
  localparam int WALK_ID_W = 2;
  localparam int MAX_WALK = 1 << WALK_ID_W;

  // Fixed pipeline latencies between units, in cycles from request to registered result
  localparam int TLB_LOOKUP_LAT = 2;
  localparam int TLB_PROBE_LAT = 1;
  localparam int WC_LOOKUP_LAT = 2;

  // AW counters seen by the AR queue for CTRL.AR_AFTER_AW, compared modulo 2**AW_CNT_W
  localparam int AW_CNT_W = 8;

  // APB
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  typedef enum logic [RESP_W-1:0] {
    RESP_OKAY   = 2'd0,
    RESP_EXOKAY = 2'd1,
    RESP_SLVERR = 2'd2,
    RESP_DECERR = 2'd3
  } axi_resp_e;

  // Page and block sizes of the 4 KB granule
  typedef enum logic [1:0] {
    PAGE_4K = 2'd0,
    PAGE_2M = 2'd1,
    PAGE_1G = 2'd2
  } page_size_e;

  // Fault types, as in the fault status registers
  typedef enum logic [2:0] {
    FAULT_NONE        = 3'd0,
    FAULT_TRANSLATION = 3'd1,
    FAULT_ADDR_SIZE   = 3'd2,
    FAULT_ACCESS      = 3'd3,
    FAULT_PERMISSION  = 3'd4,
    FAULT_EXTERNAL    = 3'd5,
    FAULT_STREAM      = 3'd6
  } fault_e;

  // Invalidation commands
  typedef enum logic [1:0] {
    INV_ALL = 2'd0,
    INV_CTX = 2'd1,
    INV_VA  = 2'd2,
    INV_IPA = 2'd3
  } inv_kind_e;

  // Walk cache entry kinds
  typedef enum logic [1:0] {
    WC_S1_TABLE = 2'd0,
    WC_S2_TABLE = 2'd1,
    WC_S2_LEAF  = 2'd2
  } wc_kind_e;

  // Descriptor fields, 4 KB granule
  localparam int DESC_VALID = 0;
  localparam int DESC_TABLE = 1;
  localparam int DESC_AP_LO = 6;
  localparam int DESC_AP_HI = 7;
  localparam int DESC_AF = 10;
  localparam int DESC_OA_LO = 12;
  localparam int DESC_OA_HI = 47;
  localparam int DESC_PXN = 53;
  localparam int DESC_XN = 54;

  // Permissions of a translation, with a disabled stage given full access
  typedef struct packed {
    logic [1:0] s1_ap;
    logic       s1_pxn;
    logic       s1_uxn;
    logic [1:0] s2_ap;
    logic       s2_xn;
  } perm_t;

  localparam perm_t PERM_ALL = '{s1_ap: 2'b01, s1_pxn: 1'b0, s1_uxn: 1'b0, s2_ap: 2'b11, s2_xn: 1'b0};

  // Context registers
  typedef struct packed {
    logic             s1_en;
    logic             s2_en;
    logic             ns;
    logic             pf_en;
    logic             irq_en;
    logic [5:0]       t0sz;
    logic [5:0]       vt0sz;
    logic [1:0]       sl0;
    logic [IPA_W-1:0] ttbr;
    logic [PA_W-1:0]  vttbr;
  } ctx_cfg_t;

  // Invalidation command, one cycle on its valid
  typedef struct packed {
    inv_kind_e          kind;
    logic [CTX_W-1:0]   ctx;
    logic [VPN_W-1:0]   page;
  } inv_cmd_t;

  // TLB entry, as filled by the walker
  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic [VPN_W-1:0]   vpn;
    logic [PPN_W-1:0]   ppn;
    page_size_e         size;
    page_size_e         s1_size;
    perm_t              perm;
    logic               used;
  } tlb_entry_t;

  // Walk request from a translation queue
  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic [VPN_W-1:0]   vpn;
    logic               hint;
  } walk_req_t;

  // Walk result, broadcast to both queues
  typedef struct packed {
    fault_e             fault;
    logic               fault_stage2;
    logic [1:0]         fault_level;
    logic               fault_s1walk;
    logic [IPA_W-1:0]   fault_ipa;
    logic [PPN_W-1:0]   ppn;
    logic [PPN_W-1:0]   ipa_ppn;
    page_size_e         size;
    page_size_e         s1_size;
    perm_t              perm;
    logic [1:0]         s1_level;
    logic [1:0]         s2_level;
  } walk_result_t;

  // Walk cache lookup and entry
  typedef struct packed {
    logic               stage2;
    logic [CTX_W-1:0]   ctx;
    logic [VPN_W-1:0]   page;
  } wc_lookup_t;

  typedef struct packed {
    wc_kind_e           kind;
    logic [CTX_W-1:0]   ctx;
    logic [1:0]         level;
    logic [VPN_W-1:0]   page;
    logic [PPN_W-1:0]   ppn;
    logic [1:0]         s2_ap;
    logic               s2_xn;
  } wc_entry_t;

  typedef struct packed {
    logic               table_hit;
    logic [1:0]         table_level;
    logic [PPN_W-1:0]   table_ppn;
    logic               leaf_hit;
    logic [1:0]         leaf_level;
    logic [PPN_W-1:0]   leaf_ppn;
    logic [1:0]         leaf_s2_ap;
    logic               leaf_s2_xn;
  } wc_result_t;

  // Fault report from a translation queue to the fault records
  typedef struct packed {
    fault_e             fault;
    logic               global_rec;
    logic [CTX_W-1:0]   ctx;
    logic               stage2;
    logic [1:0]         level;
    logic               s1walk;
    logic               write;
    logic [STREAM_W-1:0] stream;
    logic [7:0]         id;
    logic [VA_W-1:0]    va;
    logic [IPA_W-1:0]   ipa;
  } fault_rec_t;

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] REG_CTRL        = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_SYNC        = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_SYNC_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_INV_CMD     = 12'h00c;
  localparam logic [APB_ADDR_W-1:0] REG_INV_ADDR_LO = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_INV_ADDR_HI = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS  = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_STREAM_BASE = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_GFAULT_BASE = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_CTX_BASE    = 12'h100;
  localparam int REG_CTX_STRIDE = 'h40;

  // Offsets inside a context block
  localparam logic [APB_ADDR_W-1:0] CTX_CFG      = 12'h000;
  localparam logic [APB_ADDR_W-1:0] CTX_TTBR_LO  = 12'h004;
  localparam logic [APB_ADDR_W-1:0] CTX_TTBR_HI  = 12'h008;
  localparam logic [APB_ADDR_W-1:0] CTX_VTTBR_LO = 12'h00c;
  localparam logic [APB_ADDR_W-1:0] CTX_VTTBR_HI = 12'h010;
  localparam logic [APB_ADDR_W-1:0] CTX_FAULT    = 12'h020;

  // Offsets inside a fault record
  localparam logic [APB_ADDR_W-1:0] FAULT_FSR    = 12'h000;
  localparam logic [APB_ADDR_W-1:0] FAULT_VA_LO  = 12'h004;
  localparam logic [APB_ADDR_W-1:0] FAULT_VA_HI  = 12'h008;
  localparam logic [APB_ADDR_W-1:0] FAULT_IPA_LO = 12'h00c;
  localparam logic [APB_ADDR_W-1:0] FAULT_IPA_HI = 12'h010;

  // CTRL bits
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_AR_AFTER_AW = 1;
  localparam int CTRL_GFAULT_IRQ_EN = 2;

  // Context CFG fields
  localparam int CFG_S1_EN = 0;
  localparam int CFG_S2_EN = 1;
  localparam int CFG_NS = 2;
  localparam int CFG_PF_EN = 3;
  localparam int CFG_IRQ_EN = 4;
  localparam int CFG_T0SZ_LO = 8;
  localparam int CFG_VT0SZ_LO = 16;
  localparam int CFG_SL0_LO = 24;

  // Stream entry fields
  localparam int STREAM_VALID = 0;
  localparam int STREAM_CTX_LO = 4;

  // Fault status fields
  localparam int FSR_VALID = 0;
  localparam int FSR_MULTI = 1;
  localparam int FSR_TYPE_LO = 2;
  localparam int FSR_STAGE2 = 5;
  localparam int FSR_LEVEL_LO = 6;
  localparam int FSR_WRITE = 8;
  localparam int FSR_S1WALK = 9;
  localparam int FSR_STREAM_LO = 10;
  localparam int FSR_ID_LO = 16;

  // Invalidation command fields
  localparam int INV_KIND_LO = 0;
  localparam int INV_CTX_LO = 4;

  // Legal T0SZ and VT0SZ values of the 4 KB granule
  localparam int SZ_W = 6;
  localparam logic [SZ_W-1:0] T0SZ_MIN = 6'd16;
  localparam logic [SZ_W-1:0] T0SZ_MAX = 6'd39;
  localparam logic [SZ_W-1:0] VT0SZ_MIN = 6'd24;
  localparam logic [SZ_W-1:0] VT0SZ_MAX = 6'd39;

  // Clamp a size field into its legal range
  function automatic logic [SZ_W-1:0] clamp_size_field(input logic [SZ_W-1:0] value, input logic [SZ_W-1:0] low,
                                                       input logic [SZ_W-1:0] high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Bytes covered by a page size, as a mask of VPN bits that the size leaves free
  function automatic logic [VPN_W-1:0] size_vpn_mask(input page_size_e size);
    case (size)
      PAGE_1G: return VPN_W'((1 << (2 * LEVEL_BITS)) - 1);
      PAGE_2M: return VPN_W'((1 << LEVEL_BITS) - 1);
      default: return '0;
    endcase
  endfunction

  // Permission of one access under a translation's stage-1 and stage-2 bits. Each stage's check
  // reads only some bits of the permission word and of AxPROT, but every caller passes both whole.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic s1_perm_ok(input perm_t perm, input logic [PROT_W-1:0] prot, input logic write);
    logic privileged;
    logic instruction;
    privileged  = prot[0];
    instruction = prot[2];
    if (!privileged && !perm.s1_ap[0]) return 1'b0;
    if (write && perm.s1_ap[1]) return 1'b0;
    if (instruction && (privileged ? perm.s1_pxn : perm.s1_uxn)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic s2_perm_ok(input perm_t perm, input logic [PROT_W-1:0] prot, input logic write);
    logic instruction;
    instruction = prot[2];
    if (write ? !perm.s2_ap[1] : !perm.s2_ap[0]) return 1'b0;
    if (instruction && perm.s2_xn) return 1'b0;
    return 1'b1;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic perm_ok(input perm_t perm, input logic [PROT_W-1:0] prot, input logic write);
    return s1_perm_ok(perm, prot, write) && s2_perm_ok(perm, prot, write);
  endfunction

endpackage
