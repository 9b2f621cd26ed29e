// Every index of the rotator table against cosine and sine computed in real arithmetic
module fm_trig_table_tb;
  import fm_pkg::*;

  localparam int unsigned Entries = 1 << TrigIdxW;
  localparam real Pi = 3.141592653589793;
  localparam real Scale = real'(1 << TrigFrac);
  localparam int unsigned ReportLimit = 20;

  logic        [TrigIdxW-1:0] idx;
  logic signed [   TrigW-1:0] cos_value;
  logic signed [   TrigW-1:0] sin_value;

  fm_trig_table dut (
      .idx      (idx),
      .cos_value(cos_value),
      .sin_value(sin_value)
  );

  function automatic int expected_cos(int unsigned i);
    return int'($floor(Scale * $cos(2.0 * Pi * real'(i) / real'(Entries)) + 0.5));
  endfunction

  function automatic int expected_sin(int unsigned i);
    return int'($floor(Scale * $sin(2.0 * Pi * real'(i) / real'(Entries)) + 0.5));
  endfunction

  initial begin
    int unsigned checks;
    int unsigned failures;

    checks   = 0;
    failures = 0;
    for (int unsigned i = 0; i < Entries; i++) begin
      idx = TrigIdxW'(i);
      #1;
      checks += 2;
      if (int'(cos_value) != expected_cos(i) || int'(sin_value) != expected_sin(i)) begin
        failures++;
        if (failures <= ReportLimit) begin
          $display("FAIL index %0d: cos %0d sin %0d, expected %0d and %0d", i, cos_value,
                   sin_value, expected_cos(i), expected_sin(i));
        end
      end
    end

    // Spot values that a sign or mirror slip would break
    checks += 4;
    if (expected_cos(
            0
        ) != 16384 || expected_sin(
            256
        ) != 16384 || expected_cos(
            512
        ) != -16384 || expected_sin(
            768
        ) != -16384) begin
      failures++;
      $display("FAIL reference values at the quadrant edges");
    end

    $display("%0d checks, %0d failures", checks, failures);
    if (failures == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
