// One-port RAM wrapper with a registered read.
//
// A read returns data one cycle after i_en with i_we low, and o_rdata holds
// that value until the next read. Arrays of 4,096 bits or less are flops.
// With JMD_ASAP7 defined, larger arrays are tiled from fakeram7 macros: the
// width is cut into macro-wide slices, the depth into banks, and a registered
// bank select steers the read data.
module jmd_ram_sp #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int FLOP_LIMIT_BITS = 4096;

  // Macro table
  // fakeram7_64x21 is left out because above 4,096 bits it never beats the
  // 256x32 or 128x64 tiling.
  localparam int KIND_256X256 = 0;
  localparam int KIND_64X256 = 1;
  localparam int KIND_2048X39 = 2;
  localparam int KIND_128X64 = 3;
  localparam int KIND_256X32 = 4;
  localparam int KIND_256X34 = 5;
  localparam int KIND_64X25 = 6;
  localparam int KIND_64X28 = 7;
  localparam int MACRO_KINDS = KIND_64X28 + 1;

  function automatic int macro_depth(int kind);
    case (kind)
      KIND_256X256: return 256;
      KIND_64X256:  return 64;
      KIND_2048X39: return 2048;
      KIND_128X64:  return 128;
      KIND_256X32:  return 256;
      KIND_256X34:  return 256;
      default:      return 64;
    endcase
  endfunction

  function automatic int macro_width(int kind);
    case (kind)
      KIND_256X256: return 256;
      KIND_64X256:  return 256;
      KIND_2048X39: return 39;
      KIND_128X64:  return 64;
      KIND_256X32:  return 32;
      KIND_256X34:  return 34;
      KIND_64X25:   return 25;
      default:      return 28;
    endcase
  endfunction

  // Footprint in um^2 is the LEF outline grown by the 2 um placement halo,
  // plus 500 um^2 per macro for its straps and pin access. The fixed part
  // keeps us from tiling one array out of dozens of tiny macros.
  function automatic int macro_footprint(int kind);
    case (kind)
      KIND_256X256: return 3778;
      KIND_64X256:  return 2392;
      KIND_2048X39: return 4651;
      KIND_128X64:  return 1030;
      KIND_256X32:  return 1069;
      KIND_256X34:  return 1095;
      KIND_64X25:   return 671;
      default:      return 686;
    endcase
  endfunction

  function automatic int tile_count(int kind, int depth, int width);
    int banks = (depth + macro_depth(kind) - 1) / macro_depth(kind);
    int slices = (width + macro_width(kind) - 1) / macro_width(kind);
    return banks * slices;
  endfunction

  // Smallest total footprint wins, ties go to the earlier kind
  function automatic int pick_macro(int depth, int width);
    int best = 0;
    for (int kind = 1; kind < MACRO_KINDS; kind++) begin
      if (tile_count(
              kind, depth, width
          ) * macro_footprint(
              kind
          ) < tile_count(
              best, depth, width
          ) * macro_footprint(
              best
          )) begin
        best = kind;
      end
    end
    return best;
  endfunction

`ifdef JMD_ASAP7
  localparam bit MACRO_MODE = 1'b1;
`else
  localparam bit MACRO_MODE = 1'b0;
`endif
  localparam bit USE_MACRO = MACRO_MODE && (DEPTH * WIDTH > FLOP_LIMIT_BITS);

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (i_en && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macro
    localparam int KIND = pick_macro(DEPTH, WIDTH);
    localparam int MACRO_DEPTH = macro_depth(KIND);
    localparam int MACRO_WIDTH = macro_width(KIND);
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int SLICES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PAD_WIDTH = SLICES * MACRO_WIDTH;
    localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [      BANK_W-1:0] bank;
    logic [   PAD_WIDTH-1:0] wdata_pad;
    logic [   PAD_WIDTH-1:0] rdata_bank [BANKS];
    logic [       BANKS-1:0] bank_ce;
    logic [   PAD_WIDTH-1:0] rdata_pad;
    logic                    read_r;
    logic [      BANK_W-1:0] bank_r;
    logic [       WIDTH-1:0] hold_r;

    // Address split
    if (BANKS > 1) begin : g_banked
      assign macro_addr = i_addr[MACRO_ADDR_W-1:0];
      assign bank = i_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_single
      assign macro_addr = MACRO_ADDR_W'(i_addr);
      assign bank = '0;
    end

    assign wdata_pad = PAD_WIDTH'(i_wdata);

    // Macro tiles
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      assign bank_ce[b] = i_en && (bank == BANK_W'(b));

      for (genvar s = 0; s < SLICES; s++) begin : g_slice
        logic [MACRO_WIDTH-1:0] tile_wd;
        logic [MACRO_WIDTH-1:0] tile_rd;

        assign tile_wd = wdata_pad[s*MACRO_WIDTH+:MACRO_WIDTH];
        assign rdata_bank[b][s*MACRO_WIDTH+:MACRO_WIDTH] = tile_rd;

        if (KIND == KIND_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (bank_ce[b]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wd),
              .rd_out (tile_rd)
          );
        end else if (KIND == KIND_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (bank_ce[b]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wd),
              .rd_out (tile_rd)
          );
        end else if (KIND == KIND_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (bank_ce[b]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wd),
              .rd_out (tile_rd)
          );
        end else if (KIND == KIND_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (bank_ce[b]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wd),
              .rd_out (tile_rd)
          );
        end else if (KIND == KIND_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (bank_ce[b]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wd),
              .rd_out (tile_rd)
          );
        end else if (KIND == KIND_256X34) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (i_clk),
              .ce_in  (bank_ce[b]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wd),
              .rd_out (tile_rd)
          );
        end else if (KIND == KIND_64X25) begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk    (i_clk),
              .ce_in  (bank_ce[b]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wd),
              .rd_out (tile_rd)
          );
        end else begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (i_clk),
              .ce_in  (bank_ce[b]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wd),
              .rd_out (tile_rd)
          );
        end
      end
    end

    // Read steering
    // The macro output is only defined in the cycle after a read, so we keep
    // our own copy to give o_rdata the same hold behavior as the flop array.
    // read_r and bank_r need no reset because o_rdata is undefined until the
    // first read in either mode.
    always_ff @(posedge i_clk) begin
      read_r <= i_en && !i_we;
      if (i_en && !i_we) begin
        bank_r <= bank;
      end
      hold_r <= o_rdata;
    end

    assign rdata_pad = rdata_bank[bank_r];
    assign o_rdata   = read_r ? rdata_pad[WIDTH-1:0] : hold_r;

    if (PAD_WIDTH > WIDTH) begin : g_pad
      logic unused_pad_bits;
      assign unused_pad_bits = ^rdata_pad[PAD_WIDTH-1:WIDTH];
    end
  end

endmodule
