// Clock gate lane

module tb_clock_gate_lane (
    input  logic clk,
    input  logic start,
    input  int   cycles,
    output logic done
);

  logic enable;
  logic test_enable;
  logic gated_clk;

  bmcd_clock_gate dut (
      .clk        (clk),
      .enable     (enable),
      .test_enable(test_enable),
      .gated_clk  (gated_clk)
  );

  realtime clk_rise;
  realtime clk_fall;
  realtime gated_rise;
  realtime gated_fall;
  int      rises;
  int      falls;
  bit      sampled;
  int      pulses;
  int      blocked;
  int      changes_high;
  int      edges;
  bit      running;
  int      glitches;

  task automatic report_glitch(string message);
    $display("ERROR %s", message);
    glitches++;
  endtask

  // Count gated edges
  always @(posedge gated_clk) begin
    gated_rise = $realtime;
    rises++;
  end

  always @(negedge gated_clk) begin
    gated_fall = $realtime;
    falls++;
  end

  // A gated fall must have come with the last clock fall
  always @(posedge clk) begin
    clk_rise = $realtime;
    sampled  = enable | test_enable;
    if (running && falls != 0) begin
      if (falls != 1 || gated_fall != clk_fall) begin
        report_glitch(
            $sformatf(
            "clock gate: %0d falls, last at %0t, clock fell at %0t", falls, gated_fall, clk_fall));
      end
    end
    falls = 0;
  end

  // Exactly one gated rise, with the clock rise, when enable was held
  always @(negedge clk) begin
    clk_fall = $realtime;
    if (running) begin
      if (sampled && (rises != 1 || gated_rise != clk_rise)) begin
        report_glitch($sformatf(
                      "clock gate: %0d rises, last at %0t, clock rose at %0t with enable held",
                      rises,
                      gated_rise,
                      clk_rise
                      ));
      end
      if (!sampled && rises != 0) begin
        report_glitch(
            $sformatf(
            "clock gate: %0d rises, last at %0t, enable low at %0t", rises, gated_rise, clk_rise));
      end
      if (sampled) pulses++;
      else blocked++;
      edges++;
      if (edges >= cycles) running = 1'b0;
    end
    rises = 0;
  end

  // Enable changes at random times, never on a clock edge
  initial begin
    done = 1'b0;
    running = 1'b0;
    enable = 1'b0;
    test_enable = 1'b0;
    gated_rise = -1.0;
    gated_fall = -1.0;
    rises = 0;
    falls = 0;
    glitches = 0;
    pulses = 0;
    blocked = 0;
    changes_high = 0;
    edges = 0;
    wait (start);
    @(negedge clk);
    #0.3;
    running = 1'b1;
    while (running) begin
      #($urandom_range(1, 12) * 1.0);
      if (clk) changes_high++;
      if (edges > cycles / 2) test_enable = ($urandom_range(0, 3) == 0);
      enable = $urandom_range(0, 1);
    end
    $display("clock gate: %0d pulses passed, %0d blocked, %0d enable changes while clk high",
             pulses, blocked, changes_high);
    $display("MEASURE clock_gate_glitches %0d", glitches);
    if (glitches != 0) $fatal(1, "clock gate: %0d wrong or missing edges", glitches);
    if (pulses < cycles / 4 || blocked < cycles / 4 || changes_high < cycles / 8) begin
      $fatal(1, "clock gate: too few cases");
    end
    done = 1'b1;
  end

endmodule
