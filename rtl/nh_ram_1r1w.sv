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
    // Macro mapping point for ASAP7. The flow refuses flop arrays of this
    // size, so elaboration stops here until a fakeram or fakeregfile
    // instance with the same read timing is placed in this branch.
    $error("nh_ram_1r1w: no ASAP7 macro mapped for %0d x %0d bits", Depth, Width);
    assign rdata_o = '0;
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
