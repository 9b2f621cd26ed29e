// RAM wrappers against their synthesis tiling on the macro models, for eight RAM shapes
module fm_ram_tiling_tb;

  // Shapes and the tiling we expect for each (0 is flops, then the macro in its hook's order)
  localparam int unsigned DualShapes = 5;
  localparam int unsigned DualDepth[DualShapes] = '{64, 16384, 16, 200, 64};
  localparam int unsigned DualWidth[DualShapes] = '{40, 40, 505, 50, 100};
  localparam int unsigned DualTiling[DualShapes] = '{0, 3, 1, 3, 2};

  localparam int unsigned SingleShapes = 3;
  localparam int unsigned SingleDepth[SingleShapes] = '{100, 512, 4096};
  localparam int unsigned SingleWidth[SingleShapes] = '{60, 32, 39};
  localparam int unsigned SingleTiling[SingleShapes] = '{1, 2, 3};

  localparam int unsigned RandomCycles = 40000;
  localparam int unsigned MinCompared = 5000;
  localparam int unsigned ReportLimit = 20;

  logic clk = 1'b0;
  bit running = 1'b0;
  int unsigned failures = 0;

  always #5 clk = !clk;

  function automatic void report(string what);
    failures++;
    if (failures <= ReportLimit) begin
      $display("FAIL %s", what);
    end
  endfunction

  // One-read one-write shapes
  int unsigned dual_compared[DualShapes];
  int unsigned dual_tiling_seen[DualShapes];

  for (genvar i = 0; i < DualShapes; i++) begin : g_dual
    localparam int unsigned Depth = DualDepth[i];
    localparam int unsigned Width = DualWidth[i];
    localparam int unsigned AddrW = $clog2(Depth);

    localparam int unsigned RandomW = (Width + 31) / 32 * 32;

    typedef logic [Width-1:0] word_t;

    logic        [RandomW-1:0] random_word;

    logic                      rd_en = 1'b0;
    logic        [  AddrW-1:0] rd_addr = '0;
    logic                      wr_en = 1'b0;
    logic        [  AddrW-1:0] wr_addr = '0;
    word_t                     wr_data = '0;
    word_t                     expected;
    word_t                     tiled;
    bit                        written        [Depth];
    bit                        armed_q = 1'b0;
    bit                        read_q = 1'b0;
    int unsigned               filled = 0;

    fm_ram_1r1w #(
        .Depth (Depth),
        .data_t(word_t)
    ) u_behavioural (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(expected),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );

    fm_ram_1r1w_macro #(
        .Depth(Depth),
        .Width(Width)
    ) u_tiled (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(tiled),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );

    assign dual_tiling_seen[i] = int'(u_tiled.Shape);

    // Fill every word once, then random traffic with no read of the word being written
    always @(posedge clk) begin
      if (running) begin
        if (rd_en) begin
          armed_q <= written[rd_addr];
        end
        read_q <= rd_en && written[rd_addr];
        if (wr_en) begin
          written[wr_addr] = 1'b1;
        end

        if (filled < Depth) begin
          wr_en   <= 1'b1;
          wr_addr <= AddrW'(filled);
          rd_en   <= 1'b0;
          filled++;
        end else begin
          logic [AddrW-1:0] next_rd;
          logic [AddrW-1:0] next_wr;
          next_rd = AddrW'($urandom_range(Depth - 1));
          next_wr = AddrW'($urandom_range(Depth - 1));
          rd_en   <= ($urandom_range(3) != 0);
          wr_en   <= ($urandom_range(1) != 0) && next_wr != next_rd;
          rd_addr <= next_rd;
          wr_addr <= next_wr;
        end
        for (int b = 0; b < RandomW; b += 32) begin
          random_word[b+:32] = $urandom;
        end
        wr_data <= word_t'(random_word);
      end
    end

    always @(negedge clk) begin
      if (running && armed_q) begin
        if (tiled != expected) begin
          report($sformatf(
                 "1R1W %0d x %0d: tiled read %h, behavioural %h", Depth, Width, tiled, expected));
        end
        if (read_q) begin
          dual_compared[i]++;
        end
      end
    end
  end

  // Single-port shapes
  int unsigned single_compared[SingleShapes];
  int unsigned single_tiling_seen[SingleShapes];

  for (genvar i = 0; i < SingleShapes; i++) begin : g_single
    localparam int unsigned Depth = SingleDepth[i];
    localparam int unsigned Width = SingleWidth[i];
    localparam int unsigned AddrW = $clog2(Depth);

    localparam int unsigned RandomW = (Width + 31) / 32 * 32;

    typedef logic [Width-1:0] word_t;

    logic        [RandomW-1:0] random_word;

    logic                      en = 1'b0;
    logic                      we = 1'b0;
    logic        [  AddrW-1:0] addr = '0;
    word_t                     wdata = '0;
    word_t                     expected;
    word_t                     tiled;
    bit                        written        [Depth];
    bit                        armed_q = 1'b0;
    bit                        read_q = 1'b0;
    int unsigned               filled = 0;

    fm_ram_1p #(
        .Depth (Depth),
        .data_t(word_t)
    ) u_behavioural (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(expected)
    );

    fm_ram_1p_macro #(
        .Depth(Depth),
        .Width(Width)
    ) u_tiled (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(tiled)
    );

    assign single_tiling_seen[i] = int'(u_tiled.Shape);

    // A write leaves the behavioural read data undefined, so it disarms the comparison.
    always @(posedge clk) begin
      if (running) begin
        if (en) begin
          armed_q <= !we && written[addr];
        end
        read_q <= en && !we && written[addr];
        if (en && we) begin
          written[addr] = 1'b1;
        end

        if (filled < Depth) begin
          en   <= 1'b1;
          we   <= 1'b1;
          addr <= AddrW'(filled);
          filled++;
        end else begin
          en   <= ($urandom_range(3) != 0);
          we   <= ($urandom_range(2) == 0);
          addr <= AddrW'($urandom_range(Depth - 1));
        end
        for (int b = 0; b < RandomW; b += 32) begin
          random_word[b+:32] = $urandom;
        end
        wdata <= word_t'(random_word);
      end
    end

    always @(negedge clk) begin
      if (running && armed_q) begin
        if (tiled != expected) begin
          report($sformatf(
                 "1P %0d x %0d: tiled read %h, behavioural %h", Depth, Width, tiled, expected));
        end
        if (read_q) begin
          single_compared[i]++;
        end
      end
    end
  end

  // Run and verdict
  initial begin
    int unsigned total;
    int unsigned longest;

    longest = 0;
    for (int i = 0; i < DualShapes; i++) begin
      longest = (DualDepth[i] > longest) ? DualDepth[i] : longest;
    end
    for (int i = 0; i < SingleShapes; i++) begin
      longest = (SingleDepth[i] > longest) ? SingleDepth[i] : longest;
    end

    repeat (2) @(negedge clk);
    running = 1'b1;
    repeat (longest + RandomCycles) @(negedge clk);
    running = 1'b0;

    total   = 0;
    for (int i = 0; i < DualShapes; i++) begin
      $display("1R1W %0d x %0d: tiling %0d, %0d reads compared", DualDepth[i], DualWidth[i],
               dual_tiling_seen[i], dual_compared[i]);
      if (dual_tiling_seen[i] != DualTiling[i]) begin
        report($sformatf(
               "1R1W %0d x %0d: tiling %0d, expected %0d",
               DualDepth[i],
               DualWidth[i],
               dual_tiling_seen[i],
               DualTiling[i]
               ));
      end
      if (dual_compared[i] < MinCompared) begin
        report(
            $sformatf(
            "1R1W %0d x %0d: only %0d reads compared", DualDepth[i], DualWidth[i], dual_compared[i]
            ));
      end
      total += dual_compared[i];
    end
    for (int i = 0; i < SingleShapes; i++) begin
      $display("1P %0d x %0d: tiling %0d, %0d reads compared", SingleDepth[i], SingleWidth[i],
               single_tiling_seen[i], single_compared[i]);
      if (single_tiling_seen[i] != SingleTiling[i]) begin
        report($sformatf(
               "1P %0d x %0d: tiling %0d, expected %0d",
               SingleDepth[i],
               SingleWidth[i],
               single_tiling_seen[i],
               SingleTiling[i]
               ));
      end
      if (single_compared[i] < MinCompared) begin
        report($sformatf(
               "1P %0d x %0d: only %0d reads compared",
               SingleDepth[i],
               SingleWidth[i],
               single_compared[i]
               ));
      end
      total += single_compared[i];
    end

    $display("%0d reads compared, %0d failures", total, failures);
    if (failures == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
