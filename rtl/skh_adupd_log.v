// Deferred A/D log of one core
// A transactional walk logs its update here instead of writing the PTE. We keep
// eight entries in flops, merge a second update of a PTE into its entry, and at
// END hand the entries to the core's transaction set one a transfer. An entry
// made by one walk alone is dropped when that walk restarts, and an abort or
// the end of the transaction empties the log.
module skh_adupd_log #(
    parameter WALKERS = 6
) (
    clk,
    rst_n,
    log_valid_i,
    log_walker_i,
    log_addr_i,
    log_old_i,
    log_new_i,
    log_status_o,
    abort_req_o,
    abort_reason_o,
    tx_active_i,
    tx_apply_i,
    tx_applied_o,
    tx_abort_i,
    ts_valid_o,
    ts_ready_i,
    ts_addr_o,
    ts_cmp_o,
    ts_new_o,
    cas_addr_i,
    cas_hold_o,
    shown_valid_i,
    shown_addr_i,
    out_valid_i,
    out_line_i,
    walk_drop_i,
    walk_start_i,
    park_valid_i,
    park_line_equal_i,
    park_hold_o
);

  `include "skh_defs.vh"

  localparam ADDR_LSB = 3;
  localparam ADDR_W = PA_W - ADDR_LSB;
  localparam LINE_LSB = LINE_OFS_W - ADDR_LSB;

  input wire clk;
  input wire rst_n;

  // Log request of this core, taken in this cycle
  input wire log_valid_i;
  input wire [WK_W-1:0] log_walker_i;
  input wire [PA_W-1:0] log_addr_i;
  input wire [PTE_VALUE_W-1:0] log_old_i;
  input wire [PTE_VALUE_W-1:0] log_new_i;
  output reg [ADS_W-1:0] log_status_o;

  // Abort request to the transaction controller
  output reg abort_req_o;
  output reg [ABR_W-1:0] abort_reason_o;

  // Transaction controller
  input wire tx_active_i;
  input wire tx_apply_i;
  output wire tx_applied_o;
  input wire tx_abort_i;

  // Handover to the transaction set
  output wire ts_valid_o;
  input wire ts_ready_i;
  output wire [PA_W-1:0] ts_addr_o;
  output wire [PTE_VALUE_W-1:0] ts_cmp_o;
  output wire [PTE_VALUE_W-1:0] ts_new_o;

  // Compare-and-set at the head of the request queue, and the one of this
  // core shown to the memory port
  input wire [PA_W-1:0] cas_addr_i;
  output wire cas_hold_o;
  input wire shown_valid_i;
  input wire [PA_W-1:0] shown_addr_i;

  // Compare-and-sets of this core outstanding at the home
  input wire [WALKERS-1:0] out_valid_i;
  input wire [WALKERS*LINE_W-1:0] out_line_i;

  // Walks that restart or give up their walker, and walkers given a new walk
  input wire [WALKERS-1:0] walk_drop_i;
  input wire [WALKERS-1:0] walk_start_i;

  // Compare-and-sets of any core parked by walker. A park takes the line at
  // cas_addr_i, and park_line_equal_i compares the log request's line with
  // every parked one.
  input wire [WALKERS-1:0] park_valid_i;
  input wire [WALKERS-1:0] park_line_equal_i;
  output wire [WALKERS-1:0] park_hold_o;

  // Log phases
  localparam PH_W = 2;
  localparam [PH_W-1:0] PH_LOG = 2'd0;
  localparam [PH_W-1:0] PH_APPLY = 2'd1;
  localparam [PH_W-1:0] PH_DONE = 2'd2;

  integer e;
  integer w;

  reg [PH_W-1:0] phase_q;
  reg dead_q;
  reg [ADLOG_ENTRIES-1:0] valid_q;
  reg [ADLOG_ENTRIES-1:0] sent_q;
  reg [ADLOG_ENTRIES-1:0] own_q;
  reg [WK_W-1:0] owner_q[0:ADLOG_ENTRIES-1];
  reg [WALKERS-1:0] park_match_q[0:ADLOG_ENTRIES-1];
  reg [ADDR_W-1:0] addr_q[0:ADLOG_ENTRIES-1];
  reg [PTE_VALUE_W-1:0] old_q[0:ADLOG_ENTRIES-1];
  reg [PTE_VALUE_W-1:0] new_q[0:ADLOG_ENTRIES-1];

  wire [ADDR_W-1:0] log_addr = log_addr_i[PA_W-1:ADDR_LSB];
  wire [LINE_W-1:0] cas_line = cas_addr_i[PA_W-1:LINE_OFS_W];
  wire [LINE_W-1:0] shown_line = shown_addr_i[PA_W-1:LINE_OFS_W];
  wire addr_unused = ^{log_addr_i[ADDR_LSB-1:0], cas_addr_i[LINE_OFS_W-1:0], shown_addr_i[LINE_OFS_W-1:0]};

  // Entries dropped by a restart of their walk
  // A restarted walk reads its PTEs again and logs what it needs then, so an
  // entry that only it made must not stay behind to fail the compare at END.
  // Only entries of the logging phase go, because a handed-over entry is in
  // the write set already.
  reg [ADLOG_ENTRIES-1:0] drop;
  reg [ADLOG_ENTRIES-1:0] owner_start;

  always @(*) begin
    drop = {ADLOG_ENTRIES{1'b0}};
    owner_start = {ADLOG_ENTRIES{1'b0}};
    for (e = 0; e < ADLOG_ENTRIES; e = e + 1) begin
      for (w = 0; w < WALKERS; w = w + 1) begin
        if (owner_q[e] == w[WK_W-1:0]) begin
          drop[e] = valid_q[e] && own_q[e] && walk_drop_i[w] && (phase_q == PH_LOG);
          owner_start[e] = walk_start_i[w];
        end
      end
    end
  end

  wire [ADLOG_ENTRIES-1:0] live = valid_q & ~drop;

  // Entry match, free entry and next entry to hand over
  reg [ADLOG_ENTRIES-1:0] hit;
  reg [ADLOG_ENTRIES-1:0] old_equal;
  reg [ADLOG_ENTRIES-1:0] free_pick;
  reg free_found;
  reg [ADLOG_ENTRIES-1:0] send_pick;
  reg send_found;
  reg [ADDR_W-1:0] send_addr;
  reg [PTE_VALUE_W-1:0] send_old;
  reg [PTE_VALUE_W-1:0] send_new;
  reg cas_match;
  reg [ADLOG_ENTRIES-1:0] cas_equal;

  always @(*) begin
    hit = {ADLOG_ENTRIES{1'b0}};
    old_equal = {ADLOG_ENTRIES{1'b0}};
    free_pick = {ADLOG_ENTRIES{1'b0}};
    free_found = 1'b0;
    send_pick = {ADLOG_ENTRIES{1'b0}};
    send_found = 1'b0;
    send_addr = {ADDR_W{1'b0}};
    send_old = {PTE_VALUE_W{1'b0}};
    send_new = {PTE_VALUE_W{1'b0}};
    cas_match = 1'b0;
    for (e = 0; e < ADLOG_ENTRIES; e = e + 1) begin
      hit[e] = live[e] && (addr_q[e] == log_addr);
      old_equal[e] = old_q[e] == log_old_i;

      if (!live[e] && !free_found) begin
        free_pick[e] = 1'b1;
        free_found   = 1'b1;
      end

      if (valid_q[e] && !sent_q[e] && !send_found) begin
        send_pick[e] = 1'b1;
        send_found = 1'b1;
        send_addr = addr_q[e];
        send_old = old_q[e];
        send_new = new_q[e];
      end

      cas_equal[e] = addr_q[e][ADDR_W-1:LINE_LSB] == cas_line;
      if (live[e] && cas_equal[e]) begin
        cas_match = 1'b1;
      end
    end
  end

  // Compare-and-sets outstanding to the line offered next
  reg out_match;

  always @(*) begin
    out_match = 1'b0;
    for (w = 0; w < WALKERS; w = w + 1) begin
      if (out_valid_i[w] && (out_line_i[w*LINE_W+:LINE_W] == send_addr[ADDR_W-1:LINE_LSB])) begin
        out_match = 1'b1;
      end
    end
  end

  // Once the log is being handed over, a CAS of this core to a line of the log
  // waits until the transaction ends, because its snoop would abort the
  // transaction. An entry is not offered while a CAS to its line is out.
  wire send_blocked = out_match || (shown_valid_i && (shown_line == send_addr[ADDR_W-1:LINE_LSB]));

  assign cas_hold_o = (phase_q != PH_LOG) && cas_match;

  // The same rule for parked compare-and-sets, from a match bit kept for
  // every entry and parked walker
  reg [WALKERS-1:0] park_match;

  always @(*) begin
    park_match = {WALKERS{1'b0}};
    for (e = 0; e < ADLOG_ENTRIES; e = e + 1) begin
      park_match = park_match | (valid_q[e] ? park_match_q[e] : {WALKERS{1'b0}});
    end
  end

  assign park_hold_o = (phase_q != PH_LOG) ? park_match : {WALKERS{1'b0}};

  // Log request
  wire open = tx_active_i && !tx_abort_i && !dead_q && (phase_q == PH_LOG);
  wire same_old = |(hit & old_equal);
  wire full = &live;
  reg log_write;
  reg log_merge;
  reg log_abort;
  reg [ABR_W-1:0] log_reason;

  always @(*) begin
    log_write = 1'b0;
    log_merge = 1'b0;
    log_abort = 1'b0;
    log_reason = ABR_AD_CONFLICT;
    log_status_o = ADS_ABORTED;
    if (!open) begin
      // An update that comes after the handover can no longer be applied
      log_abort = tx_active_i && !tx_abort_i && !dead_q;
    end else if (|hit) begin
      log_merge = same_old;
      log_abort = !same_old;
      log_status_o = same_old ? ADS_OK : ADS_ABORTED;
    end else if (full) begin
      log_abort  = 1'b1;
      log_reason = ABR_ADLOG_CAP;
    end else begin
      log_write = 1'b1;
      log_status_o = ADS_OK;
    end
  end

  // Handover
  wire ending = !tx_active_i || tx_abort_i;
  wire send_take = ts_valid_o && ts_ready_i;

  assign ts_valid_o = (phase_q == PH_APPLY) && send_found && !send_blocked;
  assign ts_addr_o = {send_addr, {ADDR_LSB{1'b0}}};
  assign ts_cmp_o = send_old;
  assign ts_new_o = send_new;
  assign tx_applied_o = (phase_q == PH_APPLY) && !send_found && !ending;

  // Phase, valid and sent bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PH_LOG;
      dead_q <= 1'b0;
      valid_q <= {ADLOG_ENTRIES{1'b0}};
      sent_q <= {ADLOG_ENTRIES{1'b0}};
      own_q <= {ADLOG_ENTRIES{1'b0}};
      abort_req_o <= 1'b0;
      abort_reason_o <= ABR_NONE;
    end else begin
      abort_req_o <= log_valid_i && log_abort;
      if (log_valid_i && log_abort) begin
        abort_reason_o <= log_reason;
      end

      if (ending) begin
        phase_q <= PH_LOG;
        dead_q  <= 1'b0;
        valid_q <= {ADLOG_ENTRIES{1'b0}};
        sent_q  <= {ADLOG_ENTRIES{1'b0}};
      end else begin
        if (log_valid_i && log_abort) begin
          dead_q <= 1'b1;
        end

        if (log_valid_i && log_write) begin
          valid_q <= live | free_pick;
        end else begin
          valid_q <= live;
        end

        for (e = 0; e < ADLOG_ENTRIES; e = e + 1) begin
          if (log_valid_i && log_write && free_pick[e]) begin
            own_q[e] <= 1'b1;
          end else if (log_valid_i && log_merge && hit[e] && (owner_q[e] != log_walker_i)) begin
            own_q[e] <= 1'b0;
          end else if (owner_start[e]) begin
            own_q[e] <= 1'b0;
          end
        end

        if (send_take) begin
          sent_q <= sent_q | send_pick;
        end

        if (tx_apply_i && (phase_q == PH_LOG)) begin
          phase_q <= PH_APPLY;
        end else if (tx_applied_o) begin
          phase_q <= PH_DONE;
        end
      end
    end
  end

  // Entry fields are read only under their valid bits
  always @(posedge clk) begin
    for (e = 0; e < ADLOG_ENTRIES; e = e + 1) begin
      if (log_valid_i && log_write && free_pick[e]) begin
        addr_q[e]  <= log_addr;
        old_q[e]   <= log_old_i;
        new_q[e]   <= log_new_i;
        owner_q[e] <= log_walker_i;
      end else if (log_valid_i && log_merge && hit[e]) begin
        new_q[e] <= new_q[e] | log_new_i;
      end

      // A park and a log request never come in one cycle
      if (log_valid_i && log_write && free_pick[e]) begin
        park_match_q[e] <= park_line_equal_i;
      end else begin
        for (w = 0; w < WALKERS; w = w + 1) begin
          if (park_valid_i[w]) begin
            park_match_q[e][w] <= cas_equal[e];
          end
        end
      end
    end
  end

endmodule
