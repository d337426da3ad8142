// RAM wrapper with one write port and one registered read port.
//
// A read returns data one cycle after i_re, and o_rdata holds that value
// until the next read. Arrays of 4,096 bits or less are flops. With JMD_ASAP7
// defined, larger arrays are tiled from fakeregfile macros in width slices
// and depth banks, with a registered bank select on the read side.
//
// Reading the address being written in the same cycle returns the old data.
// Callers that need the new word must bypass it themselves.
module jmd_ram_1r1w #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int FLOP_LIMIT_BITS = 4096;

  // Macro table
  localparam int KIND_128X64 = 0;
  localparam int KIND_64X64 = 1;
  localparam int KIND_32X46 = 2;
  localparam int MACRO_KINDS = KIND_32X46 + 1;

  function automatic int macro_depth(int kind);
    case (kind)
      KIND_128X64: return 128;
      KIND_64X64:  return 64;
      default:     return 32;
    endcase
  endfunction

  function automatic int macro_width(int kind);
    case (kind)
      KIND_128X64: return 64;
      KIND_64X64:  return 64;
      default:     return 46;
    endcase
  endfunction

  // Footprint in um^2 is the LEF outline grown by the 2 um placement halo,
  // plus 500 um^2 per macro for its straps and pin access.
  function automatic int macro_footprint(int kind);
    case (kind)
      KIND_128X64: return 965;
      KIND_64X64:  return 896;
      default:     return 710;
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
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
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

    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [      BANK_W-1:0] write_bank;
    logic [      BANK_W-1:0] read_bank;
    logic [   PAD_WIDTH-1:0] wdata_pad;
    logic [   PAD_WIDTH-1:0] rdata_bank  [BANKS];
    logic [       BANKS-1:0] bank_wen;
    logic [       BANKS-1:0] bank_ren;
    logic [   PAD_WIDTH-1:0] rdata_pad;
    logic                    read_r;
    logic [      BANK_W-1:0] read_bank_r;
    logic [       WIDTH-1:0] hold_r;

    // Address split
    if (BANKS > 1) begin : g_banked
      assign macro_waddr = i_waddr[MACRO_ADDR_W-1:0];
      assign macro_raddr = i_raddr[MACRO_ADDR_W-1:0];
      assign write_bank  = i_waddr[ADDR_W-1:MACRO_ADDR_W];
      assign read_bank   = i_raddr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_single
      assign macro_waddr = MACRO_ADDR_W'(i_waddr);
      assign macro_raddr = MACRO_ADDR_W'(i_raddr);
      assign write_bank  = '0;
      assign read_bank   = '0;
    end

    assign wdata_pad = PAD_WIDTH'(i_wdata);

    // Macro tiles
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      assign bank_wen[b] = i_we && (write_bank == BANK_W'(b));
      assign bank_ren[b] = i_re && (read_bank == BANK_W'(b));

      for (genvar s = 0; s < SLICES; s++) begin : g_slice
        logic [MACRO_WIDTH-1:0] tile_wd;
        logic [MACRO_WIDTH-1:0] tile_rd;

        assign tile_wd = wdata_pad[s*MACRO_WIDTH+:MACRO_WIDTH];
        assign rdata_bank[b][s*MACRO_WIDTH+:MACRO_WIDTH] = tile_rd;

        if (KIND == KIND_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (i_clk),
              .wen_in   (bank_wen[b]),
              .waddr_in (macro_waddr),
              .wdata_in (tile_wd),
              .wmask_in ('1),
              .rclk     (i_clk),
              .ren_in   (bank_ren[b]),
              .raddr_in (macro_raddr),
              .rdata_out(tile_rd)
          );
        end else if (KIND == KIND_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (i_clk),
              .wen_in   (bank_wen[b]),
              .waddr_in (macro_waddr),
              .wdata_in (tile_wd),
              .wmask_in ('1),
              .rclk     (i_clk),
              .ren_in   (bank_ren[b]),
              .raddr_in (macro_raddr),
              .rdata_out(tile_rd)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (i_clk),
              .wen_in   (bank_wen[b]),
              .waddr_in (macro_waddr),
              .wdata_in (tile_wd),
              .wmask_in ('1),
              .rclk     (i_clk),
              .ren_in   (bank_ren[b]),
              .raddr_in (macro_raddr),
              .rdata_out(tile_rd)
          );
        end
      end
    end

    // Read steering
    // The macro output is only defined in the cycle after a read, so we keep
    // our own copy to hold o_rdata. read_r and read_bank_r need no reset
    // because o_rdata is undefined until the first read in either mode.
    always_ff @(posedge i_clk) begin
      read_r <= i_re;
      if (i_re) begin
        read_bank_r <= read_bank;
      end
      hold_r <= o_rdata;
    end

    assign rdata_pad = rdata_bank[read_bank_r];
    assign o_rdata   = read_r ? rdata_pad[WIDTH-1:0] : hold_r;

    if (PAD_WIDTH > WIDTH) begin : g_pad
      logic unused_pad_bits;
      assign unused_pad_bits = ^rdata_pad[PAD_WIDTH-1:WIDTH];
    end
  end

endmodule
