// Single-port RAM wrapper, one access per clock, read data one clock later
module srdc_ram_1p #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);
  `include "srdc_assert.svh"

`ifdef SRDC_ASAP7_MACROS
  import srdc_ram_pkg::*;

  localparam tiling_t Tiling = cheapest_tiling(MacroRam, Depth, Width);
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
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end
  end

`ifdef SRDC_ASAP7_MACROS
  if (UseMacros) begin : gen_macros
    // The macro models hold rd_out over write and idle cycles, as the flop
    // array holds rdata_o. A macro without that hold needs a capture register.
    logic [Cols*TileWidth-1:0] wdata_wide;
    // verilator lint_off UNUSEDSIGNAL
    // Pad columns of the last tile are never read
    logic [Rows-1:0][Cols*TileWidth-1:0] rdata_rows;
    // verilator lint_on UNUSEDSIGNAL
    logic [TileAddrW-1:0] tile_addr;
    logic [RowW-1:0] row;

    assign wdata_wide = (Cols * TileWidth)'(wdata_i);
    assign tile_addr  = TileAddrW'(addr_i);

    // Row select
    if (Rows > 1) begin : gen_rows
      logic [RowW-1:0] row_q;

      assign row = RowW'(addr_i >> TileAddrW);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          row_q <= '0;
        end else if (req_i && !we_i) begin
          row_q <= row;
        end
      end

      assign rdata_o = rdata_rows[row_q][Width-1:0];
    end else begin : gen_one_row
      assign row = '0;
      assign rdata_o = rdata_rows[0][Width-1:0];
    end

    // Macro tiles
    for (genvar r = 0; r < Rows; r++) begin : gen_row
      localparam logic [RowW-1:0] RowIndex = RowW'(r);
      logic ce;

      assign ce = req_i && (row == RowIndex);

      for (genvar c = 0; c < Cols; c++) begin : gen_col
        logic [TileWidth-1:0] wd;
        logic [TileWidth-1:0] rd;

        assign wd = wdata_wide[c*TileWidth+:TileWidth];
        assign rdata_rows[r][c*TileWidth+:TileWidth] = rd;

        case (Macro)
          0: begin : gen_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          1: begin : gen_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          2: begin : gen_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          3: begin : gen_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          4: begin : gen_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          5: begin : gen_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          6: begin : gen_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          7: begin : gen_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          default:
          begin : gen_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
        endcase
      end
    end
  end
`endif

  // An unknown enable or address would corrupt the array without a trace
  `SRDC_ASSERT_KNOWN(ReqKnown, req_i, clk_i, rst_ni)
  `SRDC_ASSERT(AccessKnown, req_i |-> !$isunknown({we_i, addr_i}), clk_i, rst_ni)
  `SRDC_ASSERT(AddrInRange, req_i |-> (32'(addr_i) < Depth), clk_i, rst_ni)

endmodule
