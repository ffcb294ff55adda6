// ============================================================================
// mcc_ram_macro_array.sv : RAM tiled from ASAP7 memory macros
// ============================================================================

module mcc_ram_macro_array #(
  parameter int  DEPTH       = 256,
  parameter int  WIDTH       = 256,
  parameter bit  SINGLE_PORT = 1'b1,
  parameter int  LANES       = 1,
  localparam int ADDR_W      = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_we,
  input  logic [LANES-1:0]  i_wlane,
  input  logic [ADDR_W-1:0] i_waddr,
  input  logic [WIDTH-1:0]  i_wdata,
  input  logic              i_re,
  input  logic [ADDR_W-1:0] i_raddr,
  output logic [WIDTH-1:0]  o_rdata
);

  // ==========================================================================
  // Macro table
  // ==========================================================================

  localparam int MACROS = 12;

  localparam int RAM7_64X21      = 0;
  localparam int RAM7_64X25      = 1;
  localparam int RAM7_64X28      = 2;
  localparam int RAM7_64X256     = 3;
  localparam int RAM7_128X64     = 4;
  localparam int RAM7_256X32     = 5;
  localparam int RAM7_256X34     = 6;
  localparam int RAM7_256X256    = 7;
  localparam int RAM7_2048X39    = 8;
  localparam int REGFILE_32X46   = 9;
  localparam int REGFILE_64X64   = 10;
  localparam int REGFILE_128X64  = 11;

  function automatic int macro_words(input int macro);
    case (macro)
      RAM7_64X21, RAM7_64X25, RAM7_64X28, RAM7_64X256, REGFILE_64X64: macro_words = 64;
      RAM7_128X64, REGFILE_128X64:                                    macro_words = 128;
      RAM7_256X32, RAM7_256X34, RAM7_256X256:                         macro_words = 256;
      RAM7_2048X39:                                                   macro_words = 2048;
      default:                                                        macro_words = 32;
    endcase
  endfunction

  function automatic int macro_bits(input int macro);
    case (macro)
      RAM7_64X21:                                 macro_bits = 21;
      RAM7_64X25:                                 macro_bits = 25;
      RAM7_64X28:                                 macro_bits = 28;
      RAM7_256X32:                                macro_bits = 32;
      RAM7_256X34:                                macro_bits = 34;
      RAM7_2048X39:                               macro_bits = 39;
      REGFILE_32X46:                              macro_bits = 46;
      RAM7_128X64, REGFILE_64X64, REGFILE_128X64: macro_bits = 64;
      default:                                    macro_bits = 256;
    endcase
  endfunction

  // Footprint in units of 10 nm, with the 2 um placement halo on every side
  function automatic int macro_footprint(input int macro);
    case (macro)
      RAM7_64X21:     macro_footprint = 951 * 1520;
      RAM7_64X25:     macro_footprint = 1711 * 1000;
      RAM7_64X28:     macro_footprint = 1863 * 1000;
      RAM7_64X256:    macro_footprint = 3725 * 5080;
      RAM7_128X64:    macro_footprint = 2072 * 2560;
      RAM7_256X32:    macro_footprint = 1236 * 4600;
      RAM7_256X34:    macro_footprint = 1293 * 4600;
      RAM7_256X256:   macro_footprint = 3725 * 8800;
      RAM7_2048X39:   macro_footprint = 2433 * 17060;
      REGFILE_32X46:  macro_footprint = 1008 * 2080;
      REGFILE_64X64:  macro_footprint = 1236 * 3200;
      default:        macro_footprint = 1236 * 3760;
    endcase
  endfunction

  function automatic bit macro_two_port(input int macro);
    macro_two_port = (macro >= REGFILE_32X46);
  endfunction

  // Smallest total footprint. A two-port array, and an array written by lanes,
  // may use register files only, because only they have a write mask.
  function automatic int pick_macro();
    longint best_cost;
    longint cost;
    int     banks;
    int     columns;
    pick_macro = REGFILE_128X64;
    best_cost  = -1;
    for (int macro = 0; macro < MACROS; macro++) begin
      if ((SINGLE_PORT && LANES == 1) || macro_two_port(macro)) begin
        banks   = (DEPTH + macro_words(macro) - 1) / macro_words(macro);
        columns = (WIDTH + macro_bits(macro) - 1) / macro_bits(macro);
        cost    = longint'(banks) * longint'(columns) * longint'(macro_footprint(macro));
        if (best_cost < 0 || cost < best_cost) begin
          best_cost  = cost;
          pick_macro = macro;
        end
      end
    end
  endfunction

  localparam int MACRO   = pick_macro();
  localparam int WORDS   = macro_words(MACRO);
  localparam int BITS    = macro_bits(MACRO);
  localparam int WORD_W  = $clog2(WORDS);
  localparam int BANKS   = (DEPTH + WORDS - 1) / WORDS;
  localparam int COLUMNS = (WIDTH + BITS - 1) / BITS;
  localparam int BANK_W  = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int PAD_W   = COLUMNS * BITS;
  localparam int LANE_W  = WIDTH / LANES;

  // ==========================================================================
  // Address split
  // ==========================================================================

  logic [WORD_W-1:0] wword;
  logic [WORD_W-1:0] rword;
  logic [BANK_W-1:0] wbank;
  logic [BANK_W-1:0] rbank;
  logic [PAD_W-1:0]  wdata_pad;
  logic [PAD_W-1:0]  wmask_pad;

  if (BANKS > 1) begin : g_banked
    assign wword = i_waddr[WORD_W-1:0];
    assign rword = i_raddr[WORD_W-1:0];
    assign wbank = BANK_W'(i_waddr >> WORD_W);
    assign rbank = BANK_W'(i_raddr >> WORD_W);
  end else begin : g_single_bank
    assign wword = WORD_W'(i_waddr);
    assign rword = WORD_W'(i_raddr);
    assign wbank = '0;
    assign rbank = '0;
  end

  assign wdata_pad = PAD_W'(i_wdata);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_mask
    assign wmask_pad[lane*LANE_W+:LANE_W] = {LANE_W{i_wlane[lane]}};
  end
  if (PAD_W > WIDTH) begin : g_pad_mask
    assign wmask_pad[PAD_W-1:WIDTH] = '0;
  end

  // ==========================================================================
  // Macro tiles
  // ==========================================================================

  logic [PAD_W-1:0] bank_rdata [BANKS];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic bank_we;
    logic bank_re;
    // Single-port macros take the shared enable and address, register files
    // their own ports
    /* verilator lint_off UNUSEDSIGNAL */
    logic ram_enable;
    logic [WORD_W-1:0] ram_addr;
    /* verilator lint_on UNUSEDSIGNAL */

    assign bank_we    = i_we && (wbank == BANK_W'(bank));
    assign bank_re    = i_re && (rbank == BANK_W'(bank));
    assign ram_enable = bank_we || bank_re;
    assign ram_addr   = bank_we ? wword : rword;

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      logic [BITS-1:0] wd;
      /* verilator lint_off UNUSEDSIGNAL */
      logic [BITS-1:0] wm;  // register files only
      /* verilator lint_on UNUSEDSIGNAL */
      logic [BITS-1:0] rd;

      assign wd = wdata_pad[column*BITS+:BITS];
      assign wm = wmask_pad[column*BITS+:BITS];
      assign bank_rdata[bank][column*BITS+:BITS] = rd;

      case (MACRO)
        RAM7_64X21: begin : g_ram
          fakeram7_64x21 u_macro (
            .clk     (i_clk),
            .ce_in   (ram_enable),
            .we_in   (bank_we),
            .addr_in (ram_addr),
            .wd_in   (wd),
            .rd_out  (rd)
          );
        end
        RAM7_64X25: begin : g_ram
          fakeram7_64x25 u_macro (
            .clk     (i_clk),
            .ce_in   (ram_enable),
            .we_in   (bank_we),
            .addr_in (ram_addr),
            .wd_in   (wd),
            .rd_out  (rd)
          );
        end
        RAM7_64X28: begin : g_ram
          fakeram7_64x28 u_macro (
            .clk     (i_clk),
            .ce_in   (ram_enable),
            .we_in   (bank_we),
            .addr_in (ram_addr),
            .wd_in   (wd),
            .rd_out  (rd)
          );
        end
        RAM7_64X256: begin : g_ram
          fakeram7_64x256 u_macro (
            .clk     (i_clk),
            .ce_in   (ram_enable),
            .we_in   (bank_we),
            .addr_in (ram_addr),
            .wd_in   (wd),
            .rd_out  (rd)
          );
        end
        RAM7_128X64: begin : g_ram
          fakeram7_128x64 u_macro (
            .clk     (i_clk),
            .ce_in   (ram_enable),
            .we_in   (bank_we),
            .addr_in (ram_addr),
            .wd_in   (wd),
            .rd_out  (rd)
          );
        end
        RAM7_256X32: begin : g_ram
          fakeram7_256x32 u_macro (
            .clk     (i_clk),
            .ce_in   (ram_enable),
            .we_in   (bank_we),
            .addr_in (ram_addr),
            .wd_in   (wd),
            .rd_out  (rd)
          );
        end
        RAM7_256X34: begin : g_ram
          fakeram7_256x34 u_macro (
            .clk     (i_clk),
            .ce_in   (ram_enable),
            .we_in   (bank_we),
            .addr_in (ram_addr),
            .wd_in   (wd),
            .rd_out  (rd)
          );
        end
        RAM7_256X256: begin : g_ram
          fakeram7_256x256 u_macro (
            .clk     (i_clk),
            .ce_in   (ram_enable),
            .we_in   (bank_we),
            .addr_in (ram_addr),
            .wd_in   (wd),
            .rd_out  (rd)
          );
        end
        RAM7_2048X39: begin : g_ram
          fakeram7_2048x39 u_macro (
            .clk     (i_clk),
            .ce_in   (ram_enable),
            .we_in   (bank_we),
            .addr_in (ram_addr),
            .wd_in   (wd),
            .rd_out  (rd)
          );
        end
        REGFILE_32X46: begin : g_regfile
          fakeregfile_32x46 u_macro (
            .wclk      (i_clk),
            .wen_in    (bank_we),
            .waddr_in  (wword),
            .wdata_in  (wd),
            .wmask_in  (wm),
            .rclk      (i_clk),
            .ren_in    (bank_re),
            .raddr_in  (rword),
            .rdata_out (rd)
          );
        end
        REGFILE_64X64: begin : g_regfile
          fakeregfile_64x64 u_macro (
            .wclk      (i_clk),
            .wen_in    (bank_we),
            .waddr_in  (wword),
            .wdata_in  (wd),
            .wmask_in  (wm),
            .rclk      (i_clk),
            .ren_in    (bank_re),
            .raddr_in  (rword),
            .rdata_out (rd)
          );
        end
        default: begin : g_regfile
          fakeregfile_128x64 u_macro (
            .wclk      (i_clk),
            .wen_in    (bank_we),
            .waddr_in  (wword),
            .wdata_in  (wd),
            .wmask_in  (wm),
            .rclk      (i_clk),
            .ren_in    (bank_re),
            .raddr_in  (rword),
            .rdata_out (rd)
          );
        end
      endcase
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  // The macros leave their outputs undefined after a write or an idle cycle,
  // so the last read word is held here as the flop model holds it.
  logic              read_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BANK_W-1:0] rbank_r;  // unread with one bank
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WIDTH-1:0]  hold_r;
  logic [WIDTH-1:0]  read_word;

  if (BANKS > 1) begin : g_bank_select
    assign read_word = bank_rdata[rbank_r][WIDTH-1:0];
  end else begin : g_one_bank
    assign read_word = bank_rdata[0][WIDTH-1:0];
  end

  assign o_rdata = read_r ? read_word : hold_r;

  always_ff @(posedge i_clk) begin
    read_r <= i_re;
    if (i_re) begin
      rbank_r <= rbank;
    end
    if (read_r) begin
      hold_r <= read_word;
    end
  end

`ifndef SYNTHESIS
  initial begin
    if (LANES < 1 || WIDTH % LANES != 0) begin
      $fatal(1, "mcc_ram_macro_array: WIDTH %0d does not split into %0d lanes", WIDTH, LANES);
    end
  end
`endif

endmodule
