`timescale 1ns / 1ps

module mpim_gate_reset_tb;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned CheckCycles = 32;

  reg clk_i;
  reg rst_ni;
  integer cycle;
  integer errors;

  // ports, the instance, idle_inputs and check_control, cut from the netlist
  `include "mpim_gate_ports.svh"

  initial begin
    clk_i = 1'b0;
    forever #0.87 clk_i = ~clk_i;
  end

  initial begin
    errors = 0;
    idle_inputs();
    rst_ni = 1'b0;
    repeat (ResetCycles) @(posedge clk_i);
    cycle = -1;
    @(negedge clk_i);
    check_control();

    // release away from the clock edge, as a synchronized reset would
    rst_ni = 1'b1;

    for (cycle = 0; cycle < CheckCycles; cycle = cycle + 1) begin
      @(negedge clk_i);
      check_control();
    end

    if (errors == 0) begin
      $display("PASS every control output known for %0d cycles after reset", CheckCycles);
    end else begin
      $display("FAIL %0d unknown control outputs after reset", errors);
    end
    $finish;
  end

endmodule
