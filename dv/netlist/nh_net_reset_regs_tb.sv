// Reset from X of the nh_regs netlist
`timescale 1ns / 1ps
module nh_net_reset_regs_tb;
  localparam UnitName = "nh_regs";
  localparam integer MaxPortBits = 4096;
  localparam integer ResetCycles = 8;
  localparam integer RunCycles = 64;
  localparam [11:0] NhSmtMode = 12'h000;

  reg clk = 1'b0;
  reg rst_n = 1'b1;
  reg psel = 1'b0;
  reg penable = 1'b0;
  reg pwrite = 1'b0;
  reg [11:0] paddr = 12'h000;
  integer cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  nh_regs u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (32'h0),
      .prdata_o        (),
      .pready_o        (),
      .pslverr_o       (),
      .shadow_o        (),
      .commit_o        (),
      .busy_i          (1'b0),
      .done_i          (1'b0),
      .live_i          ('0),
      .commit_i        ('0),
      .commit_count_i  ('0),
      .sb_stall_i      ('0),
      .cnt_load_wait_i ('0),
      .cnt_store_wait_i('0),
      .cnt_train_drop_i('0)
  );

  `include "nh_net_check.svh"

  task automatic check_outputs;
    begin
      check_known("pready_o", u_dut.pready_o, 1, cycle);
      check_known("pslverr_o", u_dut.pslverr_o, 1, cycle);
      check_known("commit_o", u_dut.commit_o, 1, cycle);
      check_known("shadow_o", u_dut.shadow_o, $bits(u_dut.shadow_o), cycle);
    end
  endtask

  initial begin
    // Clock the unknown state before the reset, then assert it between edges
    repeat (2) @(posedge clk);
    #2 rst_n = 1'b0;
    repeat (ResetCycles) begin
      @(negedge clk);
      check_outputs;
    end
    rst_n = 1'b1;

    // Read NH_SMT_MODE from the first cycle after the release
    psel  = 1'b1;
    paddr = NhSmtMode;
    @(negedge clk);
    check_outputs;
    penable = 1'b1;
    @(negedge clk);
    check_outputs;
    if (u_dut.pready_o !== 1'b1 || u_dut.pslverr_o !== 1'b0 || u_dut.prdata_o !== 32'd1)
      report("NH_SMT_MODE", cycle, "read is not 1 with PREADY and no PSLVERR");
    psel = 1'b0;
    penable = 1'b0;

    idle_and_verdict;
  end
endmodule
