// L2 TLB replay of parked misses
// A lane miss that finds no miss-queue entry it may take is parked here, in a
// per-core ring of slots, and later goes back into its bank lane as a fresh
// lookup. We send a core's head out only while the entries the core holds
// plus its replays in flight stay under its cap, so a replay that misses
// again always finds room. The queue is as deep as a core has miss ids.
// A parked miss is registered for a cycle before it joins the queue, so the
// miss queue's allocation does not reach the slots in one cycle.
module skh_l2tlb_replay #(
    parameter CORES = 8
) (
    clk,
    rst_n,
    lane_core_i,
    lane_miss_i,
    park_valid_i,
    park_id_i,
    park_acc_i,
    park_tx_i,
    park_vpn_i,
    park_ctx_i,
    back_valid_i,
    count_i,
    tx_abort_i,
    issue_i,
    sel_o,
    hold_o,
    head_id_o,
    head_acc_o,
    head_tx_o,
    head_vpn_o,
    head_ctx_o,
    head_dead_o
);

  `include "skh_defs.vh"

  localparam LANES = L2_BANKS;
  localparam SLOTS = MISS_IDS;
  localparam SLOT_CNT_W = $clog2(SLOTS + 1);
  localparam [SLOTS-1:0] FIRST_SLOT = 1;
  localparam CNT_W = 5;
  localparam SUM_W = CNT_W + 1;
  localparam CAP_VALUE = MQ_ENTRIES / CORES;
  localparam [SUM_W-1:0] CORE_CAP = CAP_VALUE[SUM_W-1:0];

  input wire clk;
  input wire rst_n;

  // Lanes in the miss queue's second cycle, with misses to park and replays
  // leaving
  input wire [LANES*CORE_W-1:0] lane_core_i;
  input wire [LANES-1:0] lane_miss_i;
  input wire [LANES-1:0] park_valid_i;
  input wire [LANES*MISS_ID_W-1:0] park_id_i;
  input wire [LANES*ACC_W-1:0] park_acc_i;
  input wire [LANES-1:0] park_tx_i;
  input wire [LANES*VPN_W-1:0] park_vpn_i;
  input wire [LANES*CTX_W-1:0] park_ctx_i;
  input wire [LANES-1:0] back_valid_i;

  // Entries held in the miss queue, and transaction aborts
  input wire [CORES*CNT_W-1:0] count_i;
  input wire [CORES-1:0] tx_abort_i;

  // Head of each core, shown to bank arbitration while sel_o is high
  input wire [CORES-1:0] issue_i;
  output wire [CORES-1:0] sel_o;
  output wire [CORES-1:0] hold_o;
  output wire [CORES*MISS_ID_W-1:0] head_id_o;
  output wire [CORES*ACC_W-1:0] head_acc_o;
  output wire [CORES-1:0] head_tx_o;
  output wire [CORES*VPN_W-1:0] head_vpn_o;
  output wire [CORES*CTX_W-1:0] head_ctx_o;
  output wire [CORES-1:0] head_dead_o;

  genvar core;
  genvar slot;

  generate
    for (core = 0; core < CORES; core = core + 1) begin : g_core
      localparam [CORE_W-1:0] CORE_ID = core;
      reg sel_q;
      reg [SLOTS-1:0] head_q;
      reg [SLOTS-1:0] tail_q;
      reg [SLOT_CNT_W-1:0] count_q;
      reg [SLOT_CNT_W-1:0] flight_q;
      reg [SLOTS-1:0] dead_q;
      reg [SLOTS-1:0] tx_q;
      reg [MISS_ID_W-1:0] id_q[0:SLOTS-1];
      reg [ACC_W-1:0] acc_q[0:SLOTS-1];
      reg [VPN_W-1:0] vpn_q[0:SLOTS-1];
      reg [CTX_W-1:0] ctx_q[0:SLOTS-1];

      // This core's lane at S4, at most one a cycle. The payload is taken
      // from the lane's miss and not its late park decision, which only sets
      // push.
      reg park;
      reg back;
      reg [MISS_ID_W-1:0] park_id;
      reg [ACC_W-1:0] park_acc;
      reg park_tx;
      reg [VPN_W-1:0] park_vpn;
      reg [CTX_W-1:0] park_ctx;
      integer l;

      always @(*) begin
        park = 1'b0;
        back = 1'b0;
        park_id = {MISS_ID_W{1'b0}};
        park_acc = {ACC_W{1'b0}};
        park_tx = 1'b0;
        park_vpn = {VPN_W{1'b0}};
        park_ctx = {CTX_W{1'b0}};
        for (l = 0; l < LANES; l = l + 1) begin
          if (lane_core_i[l*CORE_W+:CORE_W] == CORE_ID) begin
            back = back | back_valid_i[l];
            park = park | park_valid_i[l];
            if (lane_miss_i[l]) begin
              park_id = park_id | park_id_i[l*MISS_ID_W+:MISS_ID_W];
              park_acc = park_acc | park_acc_i[l*ACC_W+:ACC_W];
              park_tx = park_tx | park_tx_i[l];
              park_vpn = park_vpn | park_vpn_i[l*VPN_W+:VPN_W];
              park_ctx = park_ctx | park_ctx_i[l*CTX_W+:CTX_W];
            end
          end
        end
      end

      // Park stage. A transaction that aborts in the park cycle kills the
      // miss, since the lanes no longer see it.
      reg push;
      reg push_dead;
      reg [MISS_ID_W-1:0] push_id;
      reg [ACC_W-1:0] push_acc;
      reg push_tx;
      reg [VPN_W-1:0] push_vpn;
      reg [CTX_W-1:0] push_ctx;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          push <= 1'b0;
        end else begin
          push <= park;
        end
      end

      always @(posedge clk) begin
        push_dead <= park_tx && tx_abort_i[core];
        push_id  <= park_id;
        push_acc <= park_acc;
        push_tx  <= park_tx;
        push_vpn <= park_vpn;
        push_ctx <= park_ctx;
      end

      // The head moves on a pop, and a push lands behind the last slot in
      // use. The issue grant comes late in the cycle, so the slots never
      // shift and it only rotates the one-hot head.
      wire pop = issue_i[core];
      wire [SLOTS-1:0] head_step = {head_q[SLOTS-2:0], head_q[SLOTS-1]};
      wire [SLOTS-1:0] head_next = pop ? head_step : head_q;
      wire [SLOTS-1:0] tail_step = {tail_q[SLOTS-2:0], tail_q[SLOTS-1]};
      wire [SLOT_CNT_W-1:0] kept = count_q - {{(SLOT_CNT_W - 1) {1'b0}}, pop};
      wire [SLOT_CNT_W-1:0] count_next = kept + {{(SLOT_CNT_W - 1) {1'b0}}, push};
      wire [SLOT_CNT_W-1:0] flight_next = flight_q + {{(SLOT_CNT_W - 1) {1'b0}}, pop} -
          {{(SLOT_CNT_W - 1) {1'b0}}, back};
      reg [SLOTS-1:0] dead_next;
      reg [SLOTS-1:0] tx_next;
      integer k;

      always @(*) begin
        for (k = 0; k < SLOTS; k = k + 1) begin
          dead_next[k] = dead_q[k] || (tx_q[k] && tx_abort_i[core]);
          tx_next[k]   = tx_q[k];
          if (push && tail_q[k]) begin
            dead_next[k] = push_tx && (push_dead || tx_abort_i[core]);
            tx_next[k]   = push_tx;
          end
        end
      end

      // Room counted against the cap: held entries, replays in flight and
      // the one sent this cycle. A dead head needs no room, because the lane
      // answers it as aborted.
      wire [SUM_W-1:0] reserved = {1'b0, count_i[core*CNT_W+:CNT_W]} +
          {{(SUM_W - SLOT_CNT_W) {1'b0}}, flight_q} + {{(SUM_W - 1) {1'b0}}, pop};
      wire sel_next = (count_next != {SLOT_CNT_W{1'b0}}) &&
          ((|(dead_next & head_next)) || (reserved < CORE_CAP));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_q <= FIRST_SLOT;
          tail_q <= FIRST_SLOT;
          count_q <= {SLOT_CNT_W{1'b0}};
          flight_q <= {SLOT_CNT_W{1'b0}};
          dead_q <= {SLOTS{1'b0}};
          tx_q <= {SLOTS{1'b0}};
          sel_q <= 1'b0;
        end else begin
          head_q <= head_next;
          tail_q <= push ? tail_step : tail_q;
          count_q <= count_next;
          flight_q <= flight_next;
          dead_q <= dead_next;
          tx_q <= tx_next;
          sel_q <= sel_next;
        end
      end

      // Slot payload
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
        always @(posedge clk) begin
          if (push && tail_q[slot]) begin
            id_q[slot]  <= push_id;
            acc_q[slot] <= push_acc;
            vpn_q[slot] <= push_vpn;
            ctx_q[slot] <= push_ctx;
          end
        end
      end

      assign sel_o[core] = sel_q;
      assign hold_o[core] = push || (count_q != {SLOT_CNT_W{1'b0}}) || (flight_q != {SLOT_CNT_W{1'b0}});
      reg [MISS_ID_W-1:0] head_id;
      reg [ACC_W-1:0] head_acc;
      reg [VPN_W-1:0] head_vpn;
      reg [CTX_W-1:0] head_ctx;
      integer h;

      always @(*) begin
        head_id  = {MISS_ID_W{1'b0}};
        head_acc = {ACC_W{1'b0}};
        head_vpn = {VPN_W{1'b0}};
        head_ctx = {CTX_W{1'b0}};
        for (h = 0; h < SLOTS; h = h + 1) begin
          if (head_q[h]) begin
            head_id  = head_id | id_q[h];
            head_acc = head_acc | acc_q[h];
            head_vpn = head_vpn | vpn_q[h];
            head_ctx = head_ctx | ctx_q[h];
          end
        end
      end

      assign head_id_o[core*MISS_ID_W+:MISS_ID_W] = head_id;
      assign head_acc_o[core*ACC_W+:ACC_W] = head_acc;
      assign head_tx_o[core] = |(tx_q & head_q);
      assign head_vpn_o[core*VPN_W+:VPN_W] = head_vpn;
      assign head_ctx_o[core*CTX_W+:CTX_W] = head_ctx;
      assign head_dead_o[core] = |(dead_q & head_q);
    end
  endgenerate

endmodule
