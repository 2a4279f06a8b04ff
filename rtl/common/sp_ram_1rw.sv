// One-port RAM with a one-cycle read, in flops or ASAP7 fakeram macros
//
// Arrays of up to 4,096 bits are built from flops. Larger ones are tiled
// from one macro shape, chosen at elaboration from the width: 256x32 for
// words of up to 32 bits (tags), 128x64 above (data). Tiles stack by depth
// and sit side by side by width. The macros have no write mask, so neither
// does the wrapper. Read data appears in the cycle after a read and holds
// through idle cycles. A write leaves it undefined.
module sp_ram_1rw #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_FLOPS = (DEPTH * WIDTH) <= FLOP_MAX_BITS;

  // Macro shape
  localparam bit NARROW = WIDTH <= 32;
  localparam int unsigned MACRO_DEPTH = NARROW ? 256 : 128;
  localparam int unsigned MACRO_WIDTH = NARROW ? 32 : 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned DEPTH_TILES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned WIDTH_TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned TILE_W = (DEPTH_TILES > 1) ? $clog2(DEPTH_TILES) : 1;
  localparam int unsigned ROW_W = WIDTH_TILES * MACRO_WIDTH;

  if (USE_FLOPS) begin : g_flops

    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] mem_nxt[DEPTH];
    logic [WIDTH-1:0] rdata_r;
    logic [WIDTH-1:0] rdata_nxt;

    always_comb begin
      mem_nxt   = mem_r;
      rdata_nxt = rdata_r;

      if (i_en) begin
        if (i_we) begin
          mem_nxt[i_addr] = i_wdata;
        end else begin
          rdata_nxt = mem_r[i_addr];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      mem_r   <= mem_nxt;
      rdata_r <= rdata_nxt;
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [TILE_W-1:0] tile;
    logic [ROW_W-1:0] wdata_row;
    logic [ROW_W-1:0] rdata_row[DEPTH_TILES];

    // Address split
    if (ADDR_W > MACRO_ADDR_W) begin : g_split
      assign macro_addr = i_addr[MACRO_ADDR_W-1:0];
      assign tile = i_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_single
      always_comb begin
        macro_addr = '0;
        macro_addr[ADDR_W-1:0] = i_addr;
      end
      assign tile = '0;
    end

    always_comb begin
      wdata_row = '0;
      wdata_row[WIDTH-1:0] = i_wdata;
    end

    // Macro tiles
    for (genvar d = 0; d < DEPTH_TILES; d++) begin : g_row
      logic tile_en;

      assign tile_en = i_en && (tile == TILE_W'(unsigned'(d)));

      for (genvar w = 0; w < WIDTH_TILES; w++) begin : g_col
        if (NARROW) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_en),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_row[w*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_row[d][w*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_en),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_row[w*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_row[d][w*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // Read select
    if (DEPTH_TILES > 1) begin : g_read_mux
      logic [TILE_W-1:0] tile_r;
      logic [TILE_W-1:0] tile_nxt;

      always_comb begin
        tile_nxt = tile_r;

        if (i_en && !i_we) begin
          tile_nxt = tile;
        end
      end

      // Steers read data only, so it needs no reset
      always_ff @(posedge i_clk) begin
        tile_r <= tile_nxt;
      end

      assign o_rdata = rdata_row[tile_r][WIDTH-1:0];
    end else begin : g_read_direct
      assign o_rdata = rdata_row[0][WIDTH-1:0];
    end

  end

`ifndef SYNTHESIS
  // Elaboration checks
  if (DEPTH < 2 || (1 << ADDR_W) != DEPTH) begin : g_bad_depth
    $error("sp_ram_1rw: DEPTH %0d must be a power of two of at least 2", DEPTH);
  end
  if (WIDTH < 1) begin : g_bad_width
    $error("sp_ram_1rw: WIDTH %0d must be positive", WIDTH);
  end

  // Control known whenever the RAM is enabled
  a_enable_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}));
`endif

endmodule
