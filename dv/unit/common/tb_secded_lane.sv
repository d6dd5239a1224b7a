// SECDED lane

module tb_secded_lane #(
    parameter int DATA_W  = 32,
    parameter int VECTORS = 200,
    parameter int DOUBLES = 20000
) (
    input  logic start,
    output logic done
);

  localparam int CHECK_W = (DATA_W == 16) ? 6 : ((DATA_W == 32) ? 7 : 8);

  // Columns from the SECDED table of the user guide, data bit 0 first
  localparam byte unsigned COLUMNS16[16] = '{
      8'h07,
      8'h0b,
      8'h0d,
      8'h0e,
      8'h13,
      8'h15,
      8'h16,
      8'h19,
      8'h1a,
      8'h1c,
      8'h23,
      8'h25,
      8'h26,
      8'h29,
      8'h2a,
      8'h2c
  };
  localparam byte unsigned COLUMNS32[32] = '{
      8'h07,
      8'h0b,
      8'h0d,
      8'h0e,
      8'h13,
      8'h15,
      8'h16,
      8'h19,
      8'h1a,
      8'h1c,
      8'h23,
      8'h25,
      8'h26,
      8'h29,
      8'h2a,
      8'h2c,
      8'h31,
      8'h32,
      8'h34,
      8'h38,
      8'h43,
      8'h45,
      8'h46,
      8'h49,
      8'h4a,
      8'h4c,
      8'h51,
      8'h52,
      8'h54,
      8'h58,
      8'h61,
      8'h62
  };
  localparam byte unsigned COLUMNS64[64] = '{
      8'h07,
      8'h0b,
      8'h0d,
      8'h0e,
      8'h13,
      8'h15,
      8'h16,
      8'h19,
      8'h1a,
      8'h1c,
      8'h23,
      8'h25,
      8'h26,
      8'h29,
      8'h2a,
      8'h2c,
      8'h31,
      8'h32,
      8'h34,
      8'h38,
      8'h43,
      8'h45,
      8'h46,
      8'h49,
      8'h4a,
      8'h4c,
      8'h51,
      8'h52,
      8'h54,
      8'h58,
      8'h61,
      8'h62,
      8'h64,
      8'h68,
      8'h70,
      8'h83,
      8'h85,
      8'h86,
      8'h89,
      8'h8a,
      8'h8c,
      8'h91,
      8'h92,
      8'h94,
      8'h98,
      8'ha1,
      8'ha2,
      8'ha4,
      8'ha8,
      8'hb0,
      8'hc1,
      8'hc2,
      8'hc4,
      8'hc8,
      8'hd0,
      8'he0,
      8'h1f,
      8'h2f,
      8'h37,
      8'h3b,
      8'h3d,
      8'h3e,
      8'h4f,
      8'h57
  };

  logic [ DATA_W-1:0] data;
  logic [CHECK_W-1:0] check;
  logic [ DATA_W-1:0] stored_data;
  logic [CHECK_W-1:0] stored_check;
  logic [ DATA_W-1:0] corrected_data;
  logic               single_error;
  logic               double_error;

  bmcd_secded_enc #(
      .DATA_W(DATA_W)
  ) encoder (
      .data (data),
      .check(check)
  );

  bmcd_secded_dec #(
      .DATA_W(DATA_W)
  ) decoder (
      .data          (stored_data),
      .check         (stored_check),
      .corrected_data(corrected_data),
      .single_error  (single_error),
      .double_error  (double_error)
  );

  function automatic byte unsigned column(int index);
    case (DATA_W)
      16: return COLUMNS16[index];
      32: return COLUMNS32[index];
      default: return COLUMNS64[index];
    endcase
  endfunction

  // Model encoder
  function automatic logic [CHECK_W-1:0] model_check(logic [DATA_W-1:0] value);
    logic [CHECK_W-1:0] parity = '0;
    for (int index = 0; index < DATA_W; index++) begin
      if (value[index]) parity ^= column(index) [CHECK_W-1:0];
    end
    return parity;
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [63:0] value = {$urandom(), $urandom()};
    case ($urandom_range(
        0, 7
    ))
      0: value = '0;
      1: value = '1;
      default: ;
    endcase
    return value[DATA_W-1:0];
  endfunction

  // Flip one bit of the codeword {check, data}
  task automatic flip(int position);
    if (position < DATA_W) stored_data[position] = ~stored_data[position];
    else stored_check[position-DATA_W] = ~stored_check[position-DATA_W];
  endtask

  task automatic store(logic [DATA_W-1:0] value);
    data = value;
    #1;
    if (check !== model_check(value)) begin
      $fatal(1, "secded%0d: data %h check %h, model %h", DATA_W, value, check, model_check(value));
    end
    stored_data  = value;
    stored_check = check;
  endtask

  task automatic expect_result(logic [DATA_W-1:0] value, bit single, bit double, string what);
    #1;
    if (single_error !== single || double_error !== double ||
        (!double && corrected_data !== value)) begin
      $fatal(1, "secded%0d %s: data %h got %h single %b double %b", DATA_W, what, value,
             corrected_data, single_error, double_error);
    end
  endtask

  initial begin
    int singles;
    int doubles;
    singles = 0;
    doubles = 0;
    done = 1'b0;
    wait (start);

    // Clean words and every single-bit error
    for (int vector = 0; vector < VECTORS; vector++) begin
      logic [DATA_W-1:0] value;
      value = random_data();
      store(value);
      expect_result(value, 1'b0, 1'b0, "clean");
      for (int position = 0; position < DATA_W + CHECK_W; position++) begin
        store(value);
        flip(position);
        expect_result(value, 1'b1, 1'b0, $sformatf("single at %0d", position));
        singles++;
      end
    end
    $display("secded%0d: %0d single-bit errors corrected", DATA_W, singles);

    // Random double-bit errors
    for (int vector = 0; vector < DOUBLES; vector++) begin
      logic [DATA_W-1:0] value;
      int first;
      int second;
      value  = random_data();
      first  = $urandom_range(0, DATA_W + CHECK_W - 1);
      second = $urandom_range(0, DATA_W + CHECK_W - 2);
      if (second >= first) second++;
      store(value);
      flip(first);
      flip(second);
      expect_result(value, 1'b0, 1'b1, $sformatf("double at %0d and %0d", first, second));
      doubles++;
    end
    $display("secded%0d: %0d double-bit errors detected", DATA_W, doubles);
    $display("MEASURE secded%0d_single_checked %0d", DATA_W, singles);
    $display("MEASURE secded%0d_double_checked %0d", DATA_W, doubles);
    done = 1'b1;
  end

endmodule
