// SECDED table with shared port

module bmcd_csr_ecc_ram #(
    parameter integer DATA_W       = 32,
    parameter integer DEPTH        = 2048,
    parameter integer ADDR_W       = 11,
    parameter integer UNIT_LATENCY = 3,
    parameter integer CHECK_W      = (DATA_W <= 26) ? 6 : ((DATA_W <= 57) ? 7 : 8)
) (
    input  wire                      clk,
    input  wire                      rst_n,
    output wire                      sweep_busy,
    input  wire                      unit_req,
    input  wire [        ADDR_W-1:0] unit_address,
    output wire [        DATA_W-1:0] unit_data,
    output wire                      unit_double,
    input  wire                      aux_req,
    input  wire [        ADDR_W-1:0] aux_address,
    output wire                      aux_grant,
    output wire [        DATA_W-1:0] aux_data,
    output wire                      aux_double,
    input  wire                      apb_req,
    input  wire                      apb_write,
    input  wire [        ADDR_W-1:0] apb_address,
    input  wire [        DATA_W-1:0] apb_wdata,
    input  wire [               1:0] apb_flip,
    output reg                       apb_done,
    output reg  [        DATA_W-1:0] apb_rdata,
    output reg                       apb_double,
    input  wire                      upset_req,
    input  wire [        ADDR_W-1:0] upset_address,
    input  wire [DATA_W+CHECK_W-1:0] upset_mask,
    output reg                       upset_done,
    input  wire                      scrub_tick,
    output reg                       scrub_wrap,
    output reg                       read_single,
    output reg                       read_double,
    output reg  [        ADDR_W-1:0] read_address
);

  localparam integer WORD_W = DATA_W + CHECK_W;

  localparam [2:0] OWNER_NONE = 3'd0;
  localparam [2:0] OWNER_UNIT = 3'd1;
  localparam [2:0] OWNER_AUX = 3'd2;
  localparam [2:0] OWNER_APB = 3'd3;
  localparam [2:0] OWNER_SCRUB = 3'd4;
  localparam [2:0] OWNER_UPSET = 3'd5;

  localparam [1:0] UPSET_IDLE = 2'd0;
  localparam [1:0] UPSET_READ = 2'd1;
  localparam [1:0] UPSET_WRITE = 2'd2;
  localparam [1:0] UPSET_FINISH = 2'd3;

  reg                sweep_reg;
  reg  [ ADDR_W-1:0] sweep_address_reg;
  reg                apb_busy_reg;
  reg                scrub_pending_reg;
  reg  [ ADDR_W-1:0] scrub_address_reg;
  reg                repair_pending_reg;
  reg  [ ADDR_W-1:0] repair_address_reg;
  reg  [ DATA_W-1:0] repair_data_reg;
  reg  [        2:0] owner_reg             [0:1];
  reg  [        1:0] mask_reg;
  reg  [ ADDR_W-1:0] address_reg           [0:1];
  reg  [        2:0] decoded_owner_reg;
  reg  [ ADDR_W-1:0] decoded_address_reg;
  reg  [ DATA_W-1:0] decoded_data_reg;
  reg                decoded_single_reg;
  reg                decoded_double_reg;
  reg                overtaken_reg;
  reg                decoded_overtaken_reg;
  reg  [        1:0] upset_state_reg;
  reg  [ WORD_W-1:0] upset_word_reg;

  wire               grant_sweep;
  wire               grant_unit;
  wire               grant_apb;
  wire               grant_aux;
  wire               grant_repair;
  wire               grant_scrub;
  wire               upset_claim;
  wire               grant_upset;
  wire               upset_write;
  wire               decoded_counted;
  wire               ram_enable;
  wire               ram_write;
  wire [ ADDR_W-1:0] ram_address;
  wire [ DATA_W-1:0] write_data;
  wire [CHECK_W-1:0] write_check;
  wire [ WORD_W-1:0] ram_write_word;
  wire [ WORD_W-1:0] ram_read_word;
  wire [ DATA_W-1:0] corrected;
  wire               single_error;
  wire               double_error;
  wire               unit_masked;
  wire [ DATA_W-1:0] flip_mask;
  wire               busy_enable;
  wire               busy_clk;

  // Arbitration
  // Unit reads during the sweep are answered with zero and never reach the
  // macro, so the sweep needs no gap in the unit's requests.
  assign unit_masked = sweep_reg;
  assign grant_unit = unit_req & ~unit_masked;
  assign grant_sweep = sweep_reg & ~grant_unit;
  assign upset_claim = ((upset_state_reg == UPSET_IDLE) & upset_req) |
      (upset_state_reg == UPSET_WRITE);
  assign grant_upset = upset_claim & ~sweep_reg & ~unit_req;
  assign upset_write = grant_upset & (upset_state_reg == UPSET_WRITE);
  assign grant_apb = apb_req & ~apb_busy_reg & ~sweep_reg & ~unit_req & ~upset_claim;
  assign grant_aux = aux_req & ~sweep_reg & ~unit_req & ~upset_claim & ~grant_apb;

  // Hold repairs while an upset is in flight, so that its read and write stay together
  assign grant_repair = repair_pending_reg & ~sweep_reg & ~unit_req & ~(apb_req & ~apb_busy_reg) &
      ~aux_req & (upset_state_reg == UPSET_IDLE) & ~upset_req;
  assign grant_scrub = scrub_pending_reg & ~repair_pending_reg & ~sweep_reg & ~unit_req &
      ~(apb_req & ~apb_busy_reg) & ~aux_req & ~upset_claim;
  assign aux_grant = grant_aux;

  // Port mux
  assign ram_enable = grant_sweep | grant_unit | grant_upset | grant_apb | grant_aux |
      grant_repair | grant_scrub;
  assign ram_write = grant_sweep | upset_write | (grant_apb & apb_write) | grant_repair;
  assign ram_address = grant_sweep ? sweep_address_reg : grant_unit ? unit_address :
      grant_upset ? upset_address : grant_apb ? apb_address : grant_aux ? aux_address :
      grant_repair ? repair_address_reg : scrub_address_reg;
  assign flip_mask = {{(DATA_W - 2) {1'b0}}, apb_flip};
  assign write_data = grant_sweep ? {DATA_W{1'b0}} : grant_repair ? repair_data_reg : apb_wdata;

  bmcd_secded_enc #(
      .DATA_W(DATA_W)
  ) encoder (
      .data (write_data),
      .check(write_check)
  );

  // Store an upset word as it is, with no new check bits
  assign ram_write_word = upset_write ? upset_word_reg :
      {write_check, write_data ^ (grant_apb ? flip_mask : {DATA_W{1'b0}})};

  bmcd_ram_sp #(
      .DEPTH     (DEPTH),
      .WIDTH     (WORD_W),
      .OUTPUT_REG(1)
  ) ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (ram_enable),
      .write     (ram_write),
      .address   (ram_address),
      .write_data(ram_write_word),
      .read_data (ram_read_word)
  );

  // Decode
  bmcd_secded_dec #(
      .DATA_W(DATA_W)
  ) decoder (
      .data          (ram_read_word[DATA_W-1:0]),
      .check         (ram_read_word[WORD_W-1:DATA_W]),
      .corrected_data(corrected),
      .single_error  (single_error),
      .double_error  (double_error)
  );

  // Clock the table state only around accesses
  assign busy_enable = ~rst_n | ram_enable | unit_req | aux_req | apb_req | apb_busy_reg |
      upset_req | (upset_state_reg != UPSET_IDLE) | scrub_tick | scrub_pending_reg | scrub_wrap |
      repair_pending_reg | overtaken_reg | (owner_reg[0] != OWNER_NONE) |
      (owner_reg[1] != OWNER_NONE) | (decoded_owner_reg != OWNER_NONE) | read_single | read_double;

  bmcd_clock_gate busy_gate (
      .clk        (clk),
      .enable     (busy_enable),
      .test_enable(1'b0),
      .gated_clk  (busy_clk)
  );

  // Sweep after reset
  always @(posedge busy_clk) begin
    if (!rst_n) begin
      sweep_reg <= 1'b1;
      sweep_address_reg <= {ADDR_W{1'b0}};
    end else if (grant_sweep) begin
      sweep_address_reg <= sweep_address_reg + 1'b1;
      if (&sweep_address_reg) begin
        sweep_reg <= 1'b0;
      end
    end
  end

  assign sweep_busy = sweep_reg;

  // Read pipeline
  always @(posedge busy_clk) begin
    if (!rst_n) begin
      owner_reg[0] <= OWNER_NONE;
      owner_reg[1] <= OWNER_NONE;
      mask_reg <= 2'b00;
      address_reg[0] <= {ADDR_W{1'b0}};
      address_reg[1] <= {ADDR_W{1'b0}};
      overtaken_reg <= 1'b0;
    end else begin
      owner_reg[0] <= (grant_unit | (unit_req & unit_masked)) ? OWNER_UNIT :
          (grant_upset & ~upset_write) ? OWNER_UPSET : grant_aux ? OWNER_AUX :
          (grant_apb & ~apb_write) ? OWNER_APB : grant_scrub ? OWNER_SCRUB : OWNER_NONE;
      mask_reg[0] <= unit_req & unit_masked;
      address_reg[0] <= ram_address;
      owner_reg[1] <= owner_reg[0];
      mask_reg[1] <= mask_reg[0];
      address_reg[1] <= address_reg[0];
      overtaken_reg <= ram_write;
    end
  end

  always @(posedge busy_clk) begin
    if (!rst_n) begin
      decoded_owner_reg <= OWNER_NONE;
      decoded_address_reg <= {ADDR_W{1'b0}};
      decoded_data_reg <= {DATA_W{1'b0}};
      decoded_single_reg <= 1'b0;
      decoded_double_reg <= 1'b0;
      decoded_overtaken_reg <= 1'b0;
    end else begin
      decoded_owner_reg <= owner_reg[1];
      decoded_address_reg <= address_reg[1];
      decoded_overtaken_reg <= overtaken_reg | ram_write;
      if (owner_reg[1] != OWNER_NONE && owner_reg[1] != OWNER_UPSET) begin
        decoded_data_reg <= mask_reg[1] ? {DATA_W{1'b0}} : double_error ?
            ram_read_word[DATA_W-1:0] : corrected;
        decoded_single_reg <= ~mask_reg[1] & single_error;
        decoded_double_reg <= ~mask_reg[1] & double_error;
      end
    end
  end

  // Unit read at its fixed latency
  generate
    if (UNIT_LATENCY > 3) begin : g_unit_delay
      reg [DATA_W-1:0] unit_data_reg;
      reg              unit_double_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          unit_data_reg   <= {DATA_W{1'b0}};
          unit_double_reg <= 1'b0;
        end else begin
          unit_data_reg <= (decoded_owner_reg == OWNER_UNIT) ?
              (decoded_double_reg ? {DATA_W{1'b0}} : decoded_data_reg) : {DATA_W{1'b0}};
          unit_double_reg <= (decoded_owner_reg == OWNER_UNIT) & decoded_double_reg;
        end
      end
      assign unit_data   = unit_data_reg;
      assign unit_double = unit_double_reg;
    end else begin : g_unit_direct
      assign unit_data   = decoded_data_reg;
      assign unit_double = (decoded_owner_reg == OWNER_UNIT) & decoded_double_reg;
    end
  endgenerate

  assign aux_data   = decoded_data_reg;
  assign aux_double = (decoded_owner_reg == OWNER_AUX) & decoded_double_reg;

  // APB completion
  always @(posedge busy_clk) begin
    if (!rst_n) begin
      apb_busy_reg <= 1'b0;
      apb_done <= 1'b0;
      apb_rdata <= {DATA_W{1'b0}};
      apb_double <= 1'b0;
    end else begin
      apb_done <= (grant_apb & apb_write) | (decoded_owner_reg == OWNER_APB);
      if (decoded_owner_reg == OWNER_APB) begin
        apb_rdata  <= decoded_data_reg;
        apb_double <= decoded_double_reg;
      end else if (grant_apb) begin
        apb_double <= 1'b0;
      end
      if (grant_apb) begin
        apb_busy_reg <= 1'b1;
      end else if (apb_done) begin
        apb_busy_reg <= 1'b0;
      end
    end
  end

  // Upset injection, read the stored word and write it back inverted
  always @(posedge busy_clk) begin
    if (!rst_n) begin
      upset_state_reg <= UPSET_IDLE;
      upset_word_reg <= {WORD_W{1'b0}};
      upset_done <= 1'b0;
    end else begin
      upset_done <= 1'b0;
      case (upset_state_reg)
        UPSET_IDLE: begin
          if (grant_upset) begin
            upset_state_reg <= UPSET_READ;
          end
        end
        UPSET_READ: begin
          if (owner_reg[1] == OWNER_UPSET) begin
            upset_word_reg  <= ram_read_word ^ upset_mask;
            upset_state_reg <= UPSET_WRITE;
          end
        end
        UPSET_WRITE: begin
          if (grant_upset) begin
            upset_state_reg <= UPSET_FINISH;
            upset_done <= 1'b1;
          end
        end
        default: begin
          upset_state_reg <= UPSET_IDLE;
        end
      endcase
    end
  end

  // Scrub and repair
  // A repair is dropped when any other write reaches the table after the
  // scrub read, because it would restore stale data. Writes made while the
  // read is still in the pipeline are caught by the overtaken flags.
  always @(posedge busy_clk) begin
    if (!rst_n) begin
      scrub_pending_reg <= 1'b0;
      scrub_address_reg <= {ADDR_W{1'b0}};
      scrub_wrap <= 1'b0;
      repair_pending_reg <= 1'b0;
      repair_address_reg <= {ADDR_W{1'b0}};
      repair_data_reg <= {DATA_W{1'b0}};
    end else begin
      scrub_wrap <= 1'b0;
      if (scrub_tick) begin
        scrub_pending_reg <= 1'b1;
      end else if (grant_scrub) begin
        scrub_pending_reg <= 1'b0;
      end
      if (grant_scrub) begin
        scrub_address_reg <= scrub_address_reg + 1'b1;
        scrub_wrap <= &scrub_address_reg;
      end
      if (decoded_owner_reg == OWNER_SCRUB && decoded_single_reg && !decoded_overtaken_reg &&
          !ram_write) begin
        repair_pending_reg <= 1'b1;
        repair_address_reg <= decoded_address_reg;
        repair_data_reg <= decoded_data_reg;
      end else if (ram_write) begin
        repair_pending_reg <= 1'b0;
      end
    end
  end

  // Read results for counters and capture
  assign decoded_counted = (decoded_owner_reg != OWNER_NONE) & (decoded_owner_reg != OWNER_UPSET);

  always @(posedge busy_clk) begin
    if (!rst_n) begin
      read_single  <= 1'b0;
      read_double  <= 1'b0;
      read_address <= {ADDR_W{1'b0}};
    end else begin
      read_single  <= decoded_counted & decoded_single_reg;
      read_double  <= decoded_counted & decoded_double_reg;
      read_address <= decoded_address_reg;
    end
  end

endmodule
