// Monitor checker

module bmcd_tmon_checker #(
    parameter int CONTEXTS = 8,
    parameter int MISS_W = 36,
    parameter int MISS_DEPTH = 64,
    parameter int MISS_SPACING = 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [            CONTEXTS-1:0] load0,
    input logic [            CONTEXTS-1:0] load1,
    input logic [            CONTEXTS-1:0] busy,
    input logic [            CONTEXTS-1:0] free_context,
    input logic [                     1:0] monitor_marker,
    input logic                            miss_pop,
    input logic [$clog2(MISS_DEPTH+1)-1:0] miss_count,
    input logic [                     1:0] miss_lost,
    input logic                            result_valid,
    input logic                            m_meas_valid,
    input logic [                     1:0] m_meas_type,
    input logic                            miss_push0,
    input logic                            miss_push1,
    input logic [              MISS_W-1:0] miss_record0,
    input logic [              MISS_W-1:0] miss_record1,
    input logic [              MISS_W-1:0] miss_head,
    input logic                            miss_overrun,
    input logic                            s0_valid,
    input logic                            s0_marker,
    input logic                            s1_valid,
    input logic                            s1_marker,
    input logic                            stat_clear_lost,
    input logic [                    31:0] stat_lost
);

  // Longest context life: 272 symbols at 320 cycles plus the time-out and the tail
  localparam int MAX_AGE = 100_000;

  int markers;
  int delivered;
  int lost;
  int age[CONTEXTS];

  // Count markers in and beats out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      markers   <= 0;
      delivered <= 0;
      lost      <= 0;
    end else begin
      markers   <= markers + int'(monitor_marker[0]) + int'(monitor_marker[1]);
      delivered <= delivered + int'(result_valid) + int'(miss_pop && !result_valid);
      lost      <= lost + int'(miss_lost);
    end
  end

  // Age every busy context
  always_ff @(posedge clk) begin
    for (int index = 0; index < CONTEXTS; index++) begin
      if (!rst_n || !busy[index]) begin
        age[index] <= 0;
      end else begin
        age[index] <= age[index] + 1;
      end
    end
  end

  // A context is loaded only while free
  assert property (@(posedge clk) disable iff (!rst_n) ((load0 | load1) & busy) == '0)
  else $error("tmon loaded a busy context, %b over %b", load0 | load1, busy);

  assert property (@(posedge clk) disable iff (!rst_n) (load0 & load1) == '0)
  else $error("tmon gave one context to both lanes");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(load0) && $onehot0(load1))
  else $error("tmon loaded two contexts for one marker");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(free_context))
  else $error("tmon freed two contexts in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) (free_context & ~busy) == '0)
  else $error("tmon freed a context that held no burst");

  // Every monitor burst is in a context, in the miss queue, lost or delivered
  assert property (@(posedge clk) disable iff (!rst_n) markers == delivered + $countones(
      busy
  ) + int'(miss_count) + lost)
  else
    $error(
        "tmon burst accounting broken: %0d markers, %0d out, %0d busy, %0d queued, %0d lost",
        markers,
        delivered,
        $countones(
            busy
        ),
        miss_count,
        lost
    );

  // Misses leave no faster than the report unit updates its entries
  int miss_gap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      miss_gap <= MISS_SPACING;
    end else if (miss_pop) begin
      miss_gap <= 0;
    end else if (miss_gap < MISS_SPACING) begin
      miss_gap <= miss_gap + 1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) miss_pop |-> miss_gap >= MISS_SPACING - 1)
  else $error("tmon miss left %0d cycles after the previous one", miss_gap + 1);

  // Every context is released in bounded time
  for (genvar index = 0; index < CONTEXTS; index++) begin : g_age
    assert property (@(posedge clk) disable iff (!rst_n) age[index] < MAX_AGE)
    else $error("tmon context %0d held for %0d cycles", index, age[index]);
  end

  // Only monitor bursts leave, and nothing in reset
  assert property (@(posedge clk) disable iff (!rst_n) m_meas_valid |-> m_meas_type[1])
  else $error("tmon beat of type %0d", m_meas_type);

  assert property (@(posedge clk) !rst_n |=> !m_meas_valid)
  else $error("tmon beat valid after a reset cycle");

  // Owner of each context, set by a load and cleared by its result
  logic [CONTEXTS-1:0] owned;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned <= '0;
    end else begin
      owned <= (owned & ~free_context) | load0 | load1;
    end
  end

  formal_context_owner :
  assert property (@(posedge clk) disable iff (!rst_n) busy == owned)
  else $error("tmon busy mask %b differs from its loads and frees %b", busy, owned);

  // Miss queue order, lane 0 first within a cycle
  logic [MISS_W-1:0] miss_expected[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      miss_expected.delete();
    end else begin
      if (miss_pop && miss_expected.size() != 0) void'(miss_expected.pop_front());
      if (miss_push0) miss_expected.push_back(miss_record0);
      if (miss_push1) miss_expected.push_back(miss_record1);
    end
  end

  formal_miss_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) !miss_overrun && miss_count <= MISS_DEPTH)
  else $error("tmon miss queue overrun with %0d queued", miss_count);

  formal_miss_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(miss_count) == miss_expected.size())
  else $error("tmon miss queue holds %0d, expected %0d", miss_count, miss_expected.size());

  // Mark the first cycle whose $past lies after reset
  logic settled_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) settled_reg <= 1'b0;
    else settled_reg <= 1'b1;
  end

  // A marker is evaluated in the cycle after it leaves post, and a miss popped there is on
  // m_meas_* one cycle later
  assert property (@(posedge clk) disable iff (!rst_n) settled_reg && monitor_marker[0] |-> $past(
      s0_valid && s0_marker
  ))
  else $error("tmon evaluated a lane 0 marker that did not arrive in the cycle before");

  assert property (@(posedge clk) disable iff (!rst_n) settled_reg && monitor_marker[1] |-> $past(
      s1_valid && s1_marker
  ))
  else $error("tmon evaluated a lane 1 marker that did not arrive in the cycle before");

  assert property (@(posedge clk) disable iff (!rst_n) miss_pop |=> m_meas_valid)
  else $error("tmon popped a miss that did not reach m_meas_*");

  // A marker that takes no context is a miss. It is lost exactly when 64 misses are queued at the
  // start of its evaluation cycle. A miss popped in that cycle still counts, because it reaches
  // m_meas_* only in the next one, and a lane 0 miss of the same cycle counts for lane 1.
  logic miss_try0;
  logic miss_try1;
  logic lose0;
  logic lose1;

  always_comb begin
    miss_try0 = monitor_marker[0] && load0 == '0;
    miss_try1 = monitor_marker[1] && load1 == '0;
    lose0 = miss_try0 && miss_expected.size() >= MISS_DEPTH;
    lose1 = miss_try1 && miss_expected.size() + int'(miss_try0 && !lose0) >= MISS_DEPTH;
  end

  miss_queue_full :
  assert property (@(posedge clk) disable iff (!rst_n)
                   miss_push0 == (miss_try0 && !lose0) && miss_push1 == (miss_try1 && !lose1) &&
      int'(miss_lost) == int'(lose0) + int'(lose1))
  else
    $error(
        "tmon misses pushed %b%b and %0d lost, expected %b%b and %0d with %0d queued",
        miss_push1,
        miss_push0,
        miss_lost,
        miss_try1 && !lose1,
        miss_try0 && !lose0,
        int'(lose0) + int'(lose1),
        miss_expected.size()
    );

  // Every lost miss is in stat_lost from the cycle after its evaluation
  logic [31:0] lost_expected;
  wire  [ 1:0] lost_now = 2'(lose0) + 2'(lose1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_expected <= '0;
    end else if (stat_clear_lost) begin
      lost_expected <= 32'(lost_now);
    end else if (lost_expected > 32'hFFFF_FFFF - 32'(lost_now)) begin
      lost_expected <= 32'hFFFF_FFFF;
    end else begin
      lost_expected <= lost_expected + 32'(lost_now);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) stat_lost == lost_expected)
  else $error("tmon stat_lost %0d, %0d misses lost", stat_lost, lost_expected);

  formal_miss_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      miss_pop |-> miss_expected.size() != 0 && miss_head == miss_expected[0])
  else $error("tmon miss queue gave %h out of order", miss_head);

endmodule

bind bmcd_tmon bmcd_tmon_checker #(
    .CONTEXTS    (CONTEXTS),
    .MISS_W      (BMCD_MISS_W),
    .MISS_DEPTH  (MISS_DEPTH),
    .MISS_SPACING(MISS_SPACING)
) tmon_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .load0          (load0),
    .load1          (load1),
    .busy           (busy),
    .free_context   (free_context),
    .monitor_marker (monitor_marker),
    .miss_pop       (miss_pop),
    .miss_count     (miss_count),
    .miss_lost      (miss_lost),
    .result_valid   (result_valid),
    .m_meas_valid   (m_meas_valid),
    .m_meas_type    (m_meas_type),
    .miss_push0     (miss_push0),
    .miss_push1     (miss_push1),
    .miss_record0   (miss_record[0]),
    .miss_record1   (miss_record[1]),
    .miss_head      (miss_head),
    .miss_overrun   (miss_overrun),
    .s0_valid       (s0_valid),
    .s0_marker      (s0_marker),
    .s1_valid       (s1_valid),
    .s1_marker      (s1_marker),
    .stat_clear_lost(stat_clear_lost),
    .stat_lost      (stat_lost)
);
