// One-read one-write RAM wrapper, read data one clock later
module srdc_ram_1r1w #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);
  `include "srdc_assert.svh"

`ifdef SRDC_ASAP7_MACROS
  import srdc_ram_pkg::*;

  localparam tiling_t Tiling = cheapest_tiling(MacroRegfile, Depth, Width);
  localparam int unsigned Macro = Tiling.index;
  localparam int unsigned TileDepth = Tiling.depth;
  localparam int unsigned TileWidth = Tiling.width;
  localparam int unsigned TileAddrW = $clog2(TileDepth);
  localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam bit UseMacros = (Depth * Width > MaxFlopBits);
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : gen_flops
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
      end
    end
  end

`ifdef SRDC_ASAP7_MACROS
  if (UseMacros) begin : gen_macros
    // The macro models hold rdata_out while ren_in is low, as the flop array
    // holds rdata_o.
    logic [Cols*TileWidth-1:0] wdata_wide;
    // verilator lint_off UNUSEDSIGNAL
    // Pad columns of the last tile are never read
    logic [Rows-1:0][Cols*TileWidth-1:0] rdata_rows;
    // verilator lint_on UNUSEDSIGNAL
    logic [TileAddrW-1:0] tile_waddr;
    logic [TileAddrW-1:0] tile_raddr;
    logic [RowW-1:0] write_row;
    logic [RowW-1:0] read_row;

    assign wdata_wide = (Cols * TileWidth)'(wdata_i);
    assign tile_waddr = TileAddrW'(waddr_i);
    assign tile_raddr = TileAddrW'(raddr_i);

    // Row select
    if (Rows > 1) begin : gen_rows
      logic [RowW-1:0] read_row_q;

      assign write_row = RowW'(waddr_i >> TileAddrW);
      assign read_row  = RowW'(raddr_i >> TileAddrW);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_row_q <= '0;
        end else if (re_i) begin
          read_row_q <= read_row;
        end
      end

      assign rdata_o = rdata_rows[read_row_q][Width-1:0];
    end else begin : gen_one_row
      assign write_row = '0;
      assign read_row  = '0;
      assign rdata_o   = rdata_rows[0][Width-1:0];
    end

    // Macro tiles
    for (genvar r = 0; r < Rows; r++) begin : gen_row
      localparam logic [RowW-1:0] RowIndex = RowW'(r);
      logic wen;
      logic ren;

      assign wen = we_i && (write_row == RowIndex);
      assign ren = re_i && (read_row == RowIndex);

      for (genvar c = 0; c < Cols; c++) begin : gen_col
        logic [TileWidth-1:0] wd;
        logic [TileWidth-1:0] rd;

        assign wd = wdata_wide[c*TileWidth+:TileWidth];
        assign rdata_rows[r][c*TileWidth+:TileWidth] = rd;

        case (Macro)
          0: begin : gen_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk_i),
                .wen_in   (wen),
                .waddr_in (tile_waddr),
                .wdata_in (wd),
                .wmask_in ('1),
                .rclk     (clk_i),
                .ren_in   (ren),
                .raddr_in (tile_raddr),
                .rdata_out(rd)
            );
          end
          1: begin : gen_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (wen),
                .waddr_in (tile_waddr),
                .wdata_in (wd),
                .wmask_in ('1),
                .rclk     (clk_i),
                .ren_in   (ren),
                .raddr_in (tile_raddr),
                .rdata_out(rd)
            );
          end
          default:
          begin : gen_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (wen),
                .waddr_in (tile_waddr),
                .wdata_in (wd),
                .wmask_in ('1),
                .rclk     (clk_i),
                .ren_in   (ren),
                .raddr_in (tile_raddr),
                .rdata_out(rd)
            );
          end
        endcase
      end
    end
  end
`endif

  // An unknown enable or address would corrupt the array without a trace
  `SRDC_ASSERT_KNOWN(WriteEnableKnown, we_i, clk_i, rst_ni)
  `SRDC_ASSERT_KNOWN(ReadEnableKnown, re_i, clk_i, rst_ni)
  `SRDC_ASSERT(WriteAddrKnown, we_i |-> !$isunknown(waddr_i), clk_i, rst_ni)
  `SRDC_ASSERT(ReadAddrKnown, re_i |-> !$isunknown(raddr_i), clk_i, rst_ni)

  // The register-file macros leave a read of the word being written undefined
  `SRDC_ASSERT(NoReadOfWrittenWord, (we_i && re_i) |-> (waddr_i != raddr_i), clk_i, rst_ni)
  `SRDC_ASSERT(WriteInRange, we_i |-> (32'(waddr_i) < Depth), clk_i, rst_ni)
  `SRDC_ASSERT(ReadInRange, re_i |-> (32'(raddr_i) < Depth), clk_i, rst_ni)

endmodule
