// Register read mux

module bmcd_csr_regs_read (
    input  wire [ 13:0] word,
    input  wire [ 31:0] id_value,
    input  wire [ 31:0] build_value,
    input  wire [ 31:0] frame_cfg,
    input  wire [ 31:0] frame_active,
    input  wire [ 31:0] plan_status,
    input  wire [ 31:0] time_status,
    input  wire [ 31:0] int_status,
    input  wire [ 31:0] int_enable,
    input  wire [ 31:0] ecc_inject,
    input  wire [ 31:0] plan_upset_data,
    input  wire [ 31:0] plan_upset_check,
    input  wire [ 31:0] plan_upset,
    input  wire [415:0] counters,
    input  wire [ 31:0] scrub_period,
    input  wire [ 31:0] mem_status,
    input  wire [ 31:0] coef_error_row,
    input  wire [ 31:0] plan_error_address,
    input  wire [ 31:0] term_error_address,
    input  wire [ 31:0] in_cfg,
    input  wire [ 31:0] in_gain,
    input  wire [ 31:0] in_sat_threshold,
    input  wire [ 31:0] in_power,
    input  wire [ 31:0] in_saturated,
    input  wire [ 31:0] out_saturated,
    input  wire [ 31:0] beam_gaps,
    input  wire [ 31:0] power,
    input  wire [ 31:0] peak,
    input  wire [ 63:0] force_on,
    input  wire [ 63:0] force_off,
    input  wire [ 63:0] slot_enable,
    input  wire [ 31:0] demod_cfg,
    input  wire [ 31:0] llr_scale,
    input  wire [ 31:0] esn0_threshold,
    input  wire [ 31:0] soft_sat_threshold,
    input  wire [319:0] demod_counters,
    input  wire [ 31:0] signal_level,
    input  wire [ 31:0] uw_threshold,
    input  wire [ 31:0] period_frames,
    input  wire [255:0] monitor_counters,
    output reg          hit,
    output reg          read_only,
    output reg  [ 31:0] value
);

  // Decode one word address
  always @(*) begin
    hit = 1'b1;
    read_only = 1'b0;
    value = 32'd0;
    case (word)
      14'h000: begin
        value = id_value;
        read_only = 1'b1;
      end
      14'h001: begin
        value = build_value;
        read_only = 1'b1;
      end
      14'h002: value = frame_cfg;
      14'h003: begin
        value = frame_active;
        read_only = 1'b1;
      end
      14'h004: value = 32'd0;
      14'h005: begin
        value = plan_status;
        read_only = 1'b1;
      end
      14'h006: begin
        value = time_status;
        read_only = 1'b1;
      end
      14'h008: value = int_status;
      14'h009: value = int_enable;
      14'h00A: value = ecc_inject;
      14'h00B: value = plan_upset_data;
      14'h00C: value = plan_upset_check;
      14'h00D: value = plan_upset;
      14'h020: value = scrub_period;
      14'h021: begin
        value = mem_status;
        read_only = 1'b1;
      end
      14'h022: begin
        value = coef_error_row;
        read_only = 1'b1;
      end
      14'h023: begin
        value = plan_error_address;
        read_only = 1'b1;
      end
      14'h024: begin
        value = term_error_address;
        read_only = 1'b1;
      end
      14'h040: value = in_cfg;
      14'h041: value = in_gain;
      14'h042: value = in_sat_threshold;
      14'h043: value = in_power;
      14'h044: value = in_saturated;
      14'h045: value = out_saturated;
      14'h046: value = beam_gaps;
      14'h047: begin
        value = power;
        read_only = 1'b1;
      end
      14'h048: begin
        value = peak;
        read_only = 1'b1;
      end
      14'h080: value = force_on[31:0];
      14'h081: value = force_on[63:32];
      14'h082: value = force_off[31:0];
      14'h083: value = force_off[63:32];
      14'h084: begin
        value = slot_enable[31:0];
        read_only = 1'b1;
      end
      14'h085: begin
        value = slot_enable[63:32];
        read_only = 1'b1;
      end
      14'h0C0: value = demod_cfg;
      14'h0C1: value = llr_scale;
      14'h0C2: value = esn0_threshold;
      14'h0C3: value = soft_sat_threshold;
      14'h100: value = signal_level;
      14'h101: value = uw_threshold;
      14'h102: value = period_frames;
      default: begin
        if (word >= 14'h010 && word < 14'h01D) begin
          value = counters[(word-14'h010)*32+:32];
        end else if (word >= 14'h0D0 && word < 14'h0DA) begin
          value = demod_counters[(word-14'h0D0)*32+:32];
        end else if (word >= 14'h110 && word < 14'h118) begin
          value = monitor_counters[(word-14'h110)*32+:32];
        end else begin
          hit = 1'b0;
        end
      end
    endcase
  end

endmodule
