// Start from X of the netlist of one unit, for Icarus
`timescale 1ns / 1ps

module fm_unit_xstart_tb;

  localparam int HalfPeriod = 5;
  localparam int ResetCycles = 8;
  localparam int KnownCycles = 200;
  localparam int ReportLimit = 20;

  logic                          clk;
  logic                          rst_n;
  logic [ `FM_XSTART_INPUTS-1:0] inputs;
  logic [ `FM_XSTART_INPUTS-1:0] held_low;
  wire  [`FM_XSTART_OUTPUTS-1:0] outputs;
  logic [`FM_XSTART_OUTPUTS-1:0] checked;
  logic [`FM_XSTART_OUTPUTS-1:0] flagged;

  // Netlist on slices of inputs and outputs, the masks, valid_index and output_name
  `include "fm_xstart_ports.vh"

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  integer cycle = 0;
  integer checks = 0;
  integer unknown = 0;
  integer checked_bits = 0;
  integer flag_checks = 0;
  logic   watching = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  // Every input bit known, random but for the valids, which stay low
  task automatic drive_inputs;
    integer index;
    for (index = 0; index < `FM_XSTART_INPUTS; index = index + 1) begin
      inputs[index] = held_low[index] ? 1'b0 : $random;
    end
  endtask

  // Outputs are sampled on the falling edge, when the netlist has settled after the rising one.
  // A flag counts only while the valid of its port is high.
  always @(negedge clk) begin
    integer index;
    integer valid;
    logic   active;
    if (watching) begin
      checks = checks + 1;
      for (index = 0; index < `FM_XSTART_OUTPUTS; index = index + 1) begin
        valid  = valid_index(index);
        active = checked[index] || (flagged[index] && valid >= 0 && outputs[valid] === 1'b1);
        if (active && !checked[index]) flag_checks = flag_checks + 1;
        if (active && outputs[index] !== 1'b0 && outputs[index] !== 1'b1) begin
          unknown = unknown + 1;
          if (unknown <= ReportLimit) begin
            $display("FAIL  cycle %0d: %0s is %b", cycle, output_name(index), outputs[index]);
          end
        end
      end
    end
  end

  initial begin
    integer index;
    load_masks();
    for (index = 0; index < `FM_XSTART_OUTPUTS; index = index + 1) begin
      if (checked[index]) checked_bits = checked_bits + 1;
    end

    // Reset asserted from the first instant, with the clock running
    rst_n = 1'b0;
    drive_inputs();
    repeat (ResetCycles) begin
      @(posedge clk);
      #1 drive_inputs();
    end

    // Release on a falling edge and watch from there
    @(negedge clk);
    rst_n = 1'b1;
    watching = 1'b1;
    repeat (KnownCycles) begin
      @(posedge clk);
      #1 drive_inputs();
    end
    @(negedge clk);
    watching = 1'b0;

    $display("xstart: %0d cycles, %0d output bits checked in each, %0d flag checks, %0d unknown",
             checks, checked_bits, flag_checks, unknown);
    if (unknown == 0 && checks >= KnownCycles && checked_bits > 0) $display("xstart: PASS");
    else $display("xstart: FAIL");
    $finish;
  end

endmodule
