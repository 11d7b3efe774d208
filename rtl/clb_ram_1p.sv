// One-port RAM

module clb_ram_1p #(
  parameter int DEPTH = 64,
  parameter int WIDTH = 512,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  output logic [WIDTH-1:0]  o_rdata
);

`ifdef SYNTHESIS

  // Macro tiling
  localparam int MAX_FLOP_BITS = 4096;
  localparam int TILE_WORDS = 64;
  localparam int TILE_BITS = 256;
  localparam int TILE_ADDR_W = 6;
  localparam int COLS = (WIDTH + TILE_BITS - 1) / TILE_BITS;
  localparam int ROWS = (DEPTH + TILE_WORDS - 1) / TILE_WORDS;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PAD_W = COLS * TILE_BITS;

  // Snoop filter way macro
  localparam int WAY_WORDS = 2048;
  localparam int WAY_BITS = 39;

  if ((DEPTH == WAY_WORDS) && (WIDTH <= WAY_BITS)) begin : g_way
    // Narrower words are padded with zeros, and the padding is never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WAY_BITS-1:0] way_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    fakeram7_2048x39 u_way (
      .rd_out (way_rdata),
      .addr_in(i_addr),
      .we_in  (i_we),
      .wd_in  (WAY_BITS'(i_wdata)),
      .clk    (i_clk),
      .ce_in  (i_en)
    );

    assign o_rdata = way_rdata[WIDTH-1:0];
  end else if (DEPTH * WIDTH > MAX_FLOP_BITS) begin : g_macro
    logic [PAD_W-1:0]       wdata_pad;
    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [ROW_W-1:0]       row;
    // Tile columns past WIDTH are left unread
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PAD_W-1:0]       row_rdata [ROWS];
    /* verilator lint_on UNUSEDSIGNAL */

    // Split the address into row and word
    assign wdata_pad = PAD_W'(i_wdata);
    if (ROWS > 1) begin : g_rows
      assign tile_addr = i_addr[TILE_ADDR_W-1:0];
      assign row       = ROW_W'(i_addr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign tile_addr = TILE_ADDR_W'(i_addr);
      assign row       = '0;
    end

    // Tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeram7_64x256 u_tile (
          .rd_out (row_rdata[r][c*TILE_BITS+:TILE_BITS]),
          .addr_in(tile_addr),
          .we_in  (i_we),
          .wd_in  (wdata_pad[c*TILE_BITS+:TILE_BITS]),
          .clk    (i_clk),
          .ce_in  (i_en && (row == ROW_W'(r)))
        );
      end
    end

    // Register the row of the last read for the output mux
    if (ROWS > 1) begin : g_row_mux
      logic [ROW_W-1:0] row_sel_r;

      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          row_sel_r <= row;
        end
      end

      assign o_rdata = row_rdata[row_sel_r][WIDTH-1:0];
    end else begin : g_row_only
      assign o_rdata = row_rdata[0][WIDTH-1:0];
    end
  end else begin : g_flop
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          o_rdata <= mem_r[i_addr];
        end
      end
    end
  end

`else

  // Behavioral model
  logic [WIDTH-1:0] mem_r[DEPTH];

  // Read data is undefined after a write, so drive X to expose a user that relies on it
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
        o_rdata       <= 'x;
      end else begin
        o_rdata <= mem_r[i_addr];
      end
    end
  end

  we_known_a :
  assert property (@(posedge i_clk) i_en |-> !$isunknown(i_we));
  addr_known_a :
  assert property (@(posedge i_clk) i_en |-> !$isunknown(i_addr));
  addr_range_a :
  assert property (@(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH));

`endif

endmodule
