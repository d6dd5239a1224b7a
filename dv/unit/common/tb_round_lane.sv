// Round and saturate lane

module tb_round_lane #(
    parameter int IN_W = 32,
    parameter int SHIFT = 10,
    parameter int OUT_W = 18,
    parameter int SYMMETRIC = 0,
    parameter int RANDOM = 20000
) (
    input  logic start,
    output logic done
);

  logic signed [ IN_W-1:0] value_in;
  logic signed [OUT_W-1:0] value_out;
  logic                    saturated;

  bmcd_round_shift #(
      .IN_W     (IN_W),
      .SHIFT    (SHIFT),
      .OUT_W    (OUT_W),
      .SYMMETRIC(SYMMETRIC)
  ) dut (
      .value_in (value_in),
      .value_out(value_out),
      .saturated(saturated)
  );

  localparam longint OUT_MAX = (longint'(1) <<< (OUT_W - 1)) - 1;
  localparam longint OUT_MIN = SYMMETRIC ? -OUT_MAX : -OUT_MAX - 1;
  localparam longint IN_MAX = (longint'(1) <<< (IN_W - 1)) - 1;
  localparam longint IN_MIN = -IN_MAX - 1;

  int checked;

  // Behavioural result
  task automatic apply(longint value);
    longint rounded;
    longint expected;
    bit     expected_saturated;
    rounded = (SHIFT > 0) ? ((value + (longint'(1) <<< (SHIFT - 1))) >>> SHIFT) : value;
    expected = rounded;
    expected_saturated = 1'b0;
    if (rounded > OUT_MAX) begin
      expected = OUT_MAX;
      expected_saturated = 1'b1;
    end else if (rounded < OUT_MIN) begin
      expected = OUT_MIN;
      expected_saturated = 1'b1;
    end
    value_in = value[IN_W-1:0];
    #1;
    if (longint'(value_out) != expected || saturated !== expected_saturated) begin
      $fatal(1, "round %0d>>%0d to %0d sym %0d: in %0d out %0d sat %b, expected %0d sat %b", IN_W,
             SHIFT, OUT_W, SYMMETRIC, value, value_out, saturated, expected, expected_saturated);
    end
    checked++;
  endtask

  // Values near a boundary, clipped to the input range
  task automatic around(longint centre);
    for (longint offset = -2; offset <= 2; offset++) begin
      longint value = centre + offset;
      if (value >= IN_MIN && value <= IN_MAX) apply(value);
    end
  endtask

  initial begin
    done = 1'b0;
    checked = 0;
    wait (start);

    // Input range ends and zero
    around(IN_MIN + 2);
    around(IN_MAX - 2);
    around(0);

    // Rounding ties and saturation thresholds
    for (longint step = -4; step <= 4; step++) begin
      around(step <<< SHIFT);
      if (SHIFT > 0) around((step <<< SHIFT) + (longint'(1) <<< (SHIFT - 1)));
    end
    around(OUT_MAX <<< SHIFT);
    around((OUT_MAX + 1) <<< SHIFT);
    around(OUT_MIN <<< SHIFT);
    around((OUT_MIN - 1) <<< SHIFT);
    if (SHIFT > 0) begin
      around((OUT_MAX <<< SHIFT) + (longint'(1) <<< (SHIFT - 1)));
      around((OUT_MIN <<< SHIFT) - (longint'(1) <<< (SHIFT - 1)));
    end

    // Every input when small, random otherwise
    if (IN_W <= 14) begin
      for (longint value = IN_MIN; value <= IN_MAX; value++) apply(value);
    end else begin
      for (int vector = 0; vector < RANDOM; vector++) begin
        apply(longint'({$urandom(), $urandom()}) >>> (64 - IN_W));
      end
    end

    $display("round %0d>>%0d to %0d sym %0d: %0d values checked", IN_W, SHIFT, OUT_W, SYMMETRIC,
             checked);
    done = 1'b1;
  end

endmodule
