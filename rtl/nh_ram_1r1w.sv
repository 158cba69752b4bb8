// One-write, one-read RAM with a synchronous read
//
// Read data appears in the cycle after the read address and holds until the
// next read. The array is never reset, so an entry that has not been written
// since reset reads as undefined. A read of the address written in the same
// cycle is also undefined; every user keeps a cycle between the write of an
// entry and its first read.
module nh_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter type data_t = logic [31:0],
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic              we_i,
    input logic  [AddrW-1:0] waddr_i,
    input data_t             wdata_i,

    input  logic              re_i,
    input  logic  [AddrW-1:0] raddr_i,
    output data_t             rdata_o
);

  localparam int unsigned Width = $bits(data_t);
  localparam int unsigned MacroMinBits = 4096;

`ifdef NH_ASAP7_MACROS
  localparam bit MacrosMapped = 1'b1;
`else
  localparam bit MacrosMapped = 1'b0;
`endif
  localparam bit UseMacro = MacrosMapped && (Depth * Width > MacroMinBits);

  if (UseMacro) begin : g_macro
    // Tiles of the ASAP7 64x64 register file, side by side for width. The
    // macro reads on rclk like the model below, so the wrapper timing holds.
    localparam int unsigned TileDepth = 64;
    localparam int unsigned TileWidth = 64;
    localparam int unsigned Tiles = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned PaddedWidth = Tiles * TileWidth;

    logic [PaddedWidth-1:0] wdata_padded;
    logic [PaddedWidth-1:0] rdata_padded;
    logic [5:0] waddr_tile;
    logic [5:0] raddr_tile;

    if (Depth > TileDepth) begin : g_too_deep
      $error("nh_ram_1r1w: no ASAP7 macro mapped for depth %0d", Depth);
    end

    assign wdata_padded = PaddedWidth'(wdata_i);
    assign waddr_tile   = 6'(waddr_i);
    assign raddr_tile   = 6'(raddr_i);

    for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .rdata_out(rdata_padded[tile*TileWidth+:TileWidth]),
          .wen_in   (we_i),
          .ren_in   (re_i),
          .raddr_in (raddr_tile),
          .waddr_in (waddr_tile),
          .wdata_in (wdata_padded[tile*TileWidth+:TileWidth]),
          .wmask_in ({TileWidth{1'b1}})
      );
    end

    assign rdata_o = data_t'(rdata_padded[Width-1:0]);
  end else begin : g_model
    data_t mem_q[Depth];
    data_t rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 1)
    else $fatal(1, "nh_ram_1r1w: Depth must be at least 1");
  end

  a_waddr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> 32'(waddr_i) < Depth);

  a_raddr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> 32'(raddr_i) < Depth);

  a_no_same_cycle_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (we_i && re_i) |-> waddr_i != raddr_i);
`endif

endmodule
