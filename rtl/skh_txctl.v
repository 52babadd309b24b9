// Per-core transaction controller
// We run the core's BEGIN, END, ABORT and TEST operations with nesting
// flattened to depth seven, and turn every abort source into exactly one abort
// event. END at depth 1 has the deferred A/D updates handed to the set, waits
// for ownership, takes the commit decision a cycle ahead with the snoop check
// held, commits, and then holds the L1 until the clears have landed. Conflict
// aborts are counted toward the serialization token, and a BEGIN that needs
// the token is answered once it is granted.
module skh_txctl #(
    // verilator lint_off UNUSEDPARAM
    // Every core builds the same logic, so CORE_ID only names the instance
    parameter CORE_ID = 0
    // verilator lint_on UNUSEDPARAM
) (
    clk,
    rst_n,
    txop_valid_i,
    txop_ready_o,
    txop_op_i,
    txop_code_i,
    txop_rsp_valid_o,
    txop_rsp_status_o,
    txop_rsp_depth_o,
    txab_valid_o,
    txab_reason_o,
    txab_code_o,
    txab_retry_o,
    txab_token_o,
    l1_active_o,
    l1_hold_o,
    l1_commit_o,
    l1_abort_o,
    l1_abort_req_i,
    l1_abort_reason_i,
    ts_active_o,
    ts_abort_o,
    ts_hold_o,
    ts_commit_o,
    ts_holder_o,
    ts_owned_i,
    ts_vrd_pending_i,
    ts_abort_req_i,
    ts_abort_reason_i,
    ts_clear_done_i,
    ad_apply_o,
    ad_applied_i,
    ad_abort_req_i,
    ad_abort_reason_i,
    tok_req_o,
    tok_grant_i,
    tok_release_o,
    cfg_tok_thr_i
);

  `include "skh_defs.vh"

  input wire clk;
  input wire rst_n;

  // Operations
  input wire txop_valid_i;
  output wire txop_ready_o;
  input wire [TXOP_W-1:0] txop_op_i;
  input wire [CODE_W-1:0] txop_code_i;
  output wire txop_rsp_valid_o;
  output wire [TXST_W-1:0] txop_rsp_status_o;
  output wire [DEPTH_W-1:0] txop_rsp_depth_o;

  // Abort events
  output wire txab_valid_o;
  output wire [ABR_W-1:0] txab_reason_o;
  output wire [CODE_W-1:0] txab_code_o;
  output wire txab_retry_o;
  output wire txab_token_o;

  // L1 TLB controls
  output wire l1_active_o;
  output wire l1_hold_o;
  output wire l1_commit_o;
  output wire l1_abort_o;
  input wire l1_abort_req_i;
  input wire [ABR_W-1:0] l1_abort_reason_i;

  // Transaction set controls
  output wire ts_active_o;
  output wire ts_abort_o;
  output wire ts_hold_o;
  output wire ts_commit_o;
  output wire ts_holder_o;
  input wire ts_owned_i;
  input wire ts_vrd_pending_i;
  input wire ts_abort_req_i;
  input wire [ABR_W-1:0] ts_abort_reason_i;
  input wire ts_clear_done_i;

  // Deferred A/D log
  output wire ad_apply_o;
  input wire ad_applied_i;
  input wire ad_abort_req_i;
  input wire [ABR_W-1:0] ad_abort_reason_i;

  // Serialization token
  output wire tok_req_o;
  input wire tok_grant_i;
  output wire tok_release_o;
  input wire [CFG_TOK_THR_W-1:0] cfg_tok_thr_i;

  // Controller states
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_RUN = 3'd1;
  localparam [ST_W-1:0] ST_OWN = 3'd2;
  localparam [ST_W-1:0] ST_COMMIT = 3'd3;
  localparam [ST_W-1:0] ST_CLEAR = 3'd4;
  localparam [ST_W-1:0] ST_TOKEN = 3'd5;
  localparam [ST_W-1:0] ST_APPLY = 3'd6;

  localparam CNT_W = CFG_TOK_THR_W;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam [DEPTH_W-1:0] DEPTH_TOP = MAX_DEPTH;
  localparam [DEPTH_W-1:0] DEPTH_ONE = 1;

  reg  [   ST_W-1:0] state_q;
  reg  [DEPTH_W-1:0] depth_q;
  reg                alive_q;

  reg                rsp_valid_q;
  reg  [ TXST_W-1:0] rsp_status_q;
  reg  [DEPTH_W-1:0] rsp_depth_q;

  reg                abort_q;
  reg  [  ABR_W-1:0] abort_reason_q;
  reg  [ CODE_W-1:0] abort_code_q;
  reg                abort_retry_q;
  reg                abort_token_q;

  reg                apply_q;
  reg                commit_clear_q;
  reg                clear_seen_q;

  reg  [  CNT_W-1:0] conflicts_q;
  reg                tok_req_q;
  reg                holder_q;
  reg                grant_q;
  reg                release_q;

  // Operation decode
  wire               op_take;
  wire               op_begin;
  wire               op_end;
  wire               op_abort;
  wire               op_test;

  assign op_take  = txop_valid_i && txop_ready_o;
  assign op_begin = op_take && (txop_op_i == TXOP_BEGIN);
  assign op_end   = op_take && (txop_op_i == TXOP_END);
  assign op_abort = op_take && (txop_op_i == TXOP_ABORT);
  assign op_test  = op_take && (txop_op_i == TXOP_TEST);

  // Abort sources
  wire tx_live;
  wire ext_abort;
  wire nest_abort;
  wire own_abort;
  wire abort_go;

  assign tx_live = (state_q == ST_RUN) || (state_q == ST_APPLY) || (state_q == ST_OWN);
  assign ext_abort = tx_live && (ts_abort_req_i || l1_abort_req_i || ad_abort_req_i);
  assign nest_abort = (state_q == ST_RUN) && op_begin && (depth_q == DEPTH_TOP);
  assign own_abort = (state_q == ST_RUN) && (op_abort || nest_abort);
  assign abort_go = ext_abort || own_abort;

  // One reason when sources meet. The txset goes first, so that a conflict
  // always reaches the token counter, then the L1, then the A/D log, then the
  // core's own operation.
  reg [ABR_W-1:0] abort_reason;
  reg [CODE_W-1:0] abort_code;
  reg abort_retry;

  always @(*) begin
    abort_code = {CODE_W{1'b0}};
    if (ts_abort_req_i && tx_live) begin
      abort_reason = ts_abort_reason_i;
    end else if (l1_abort_req_i && tx_live) begin
      abort_reason = l1_abort_reason_i;
    end else if (ad_abort_req_i && tx_live) begin
      abort_reason = ad_abort_reason_i;
    end else if (op_abort) begin
      abort_reason = ABR_EXPLICIT;
      abort_code   = txop_code_i;
    end else begin
      abort_reason = ABR_NESTING;
    end

    case (abort_reason)
      ABR_CONFLICT, ABR_SHOOTDOWN, ABR_AD_CONFLICT: abort_retry = 1'b1;
      ABR_EXPLICIT: abort_retry = abort_code[CODE_W-1];
      default: abort_retry = 1'b0;
    endcase
  end

  // Commit decision from registered txset state. ts_hold_o follows
  // ts_owned_i and ts_vrd_pending_i in the same cycle, so both must come
  // straight from txset registers to avoid a loop through the snoop hold.
  wire ready_to_commit;
  wire clear_done;

  assign ready_to_commit = (state_q == ST_OWN) && ts_owned_i && !ts_vrd_pending_i;
  assign clear_done = clear_seen_q || ts_clear_done_i;

  // Token
  wire grant_fell;
  wire token_wait;
  wire begin_holder;
  wire holder_start;
  wire conflict_abort;
  wire [CNT_W-1:0] conflicts_next;
  wire token_ask;

  assign grant_fell = grant_q && !tok_grant_i && !holder_q;
  assign token_wait = tok_req_q && !grant_fell;
  assign begin_holder = tok_req_q && tok_grant_i;
  assign holder_start = (state_q == ST_TOKEN) || ((state_q == ST_IDLE) && op_begin);

  // The holder returns its token when it aborts, so its conflicts are not
  // counted. A grant that falls before a BEGIN took it drops the request too,
  // so the next BEGIN does not wait for a grant that will never come.
  assign conflict_abort = abort_go && !holder_q && (abort_reason == ABR_CONFLICT);
  assign conflicts_next = (conflicts_q == CNT_MAX) ? CNT_MAX : conflicts_q + 1'b1;
  assign token_ask = conflict_abort && (cfg_tok_thr_i != {CNT_W{1'b0}})
      && (conflicts_next >= cfg_tok_thr_i);

  // State, depth and answers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      depth_q      <= {DEPTH_W{1'b0}};
      rsp_valid_q  <= 1'b0;
      rsp_status_q <= TXST_OK;
      rsp_depth_q  <= {DEPTH_W{1'b0}};
    end else begin
      rsp_valid_q <= 1'b0;

      case (state_q)
        ST_IDLE: begin
          if (op_begin) begin
            if (token_wait && !tok_grant_i) begin
              state_q <= ST_TOKEN;
            end else begin
              state_q      <= ST_RUN;
              depth_q      <= DEPTH_ONE;
              rsp_valid_q  <= 1'b1;
              rsp_status_q <= TXST_OK;
              rsp_depth_q  <= DEPTH_ONE;
            end
          end else if (op_take) begin
            rsp_valid_q  <= 1'b1;
            rsp_status_q <= (op_test) ? TXST_OK : TXST_NOT_IN_TX;
            rsp_depth_q  <= {DEPTH_W{1'b0}};
          end
        end

        ST_TOKEN: begin
          if (tok_grant_i) begin
            state_q      <= ST_RUN;
            depth_q      <= DEPTH_ONE;
            rsp_valid_q  <= 1'b1;
            rsp_status_q <= TXST_OK;
            rsp_depth_q  <= DEPTH_ONE;
          end
        end

        // A BEGIN or END that meets an abort is answered aborted. ABORT and
        // TEST are answered OK at depth 0, as if the abort came first.
        ST_RUN: begin
          if (abort_go) begin
            state_q      <= ST_IDLE;
            depth_q      <= {DEPTH_W{1'b0}};
            rsp_valid_q  <= op_take;
            rsp_status_q <= (op_begin || op_end) ? TXST_ABORTED : TXST_OK;
            rsp_depth_q  <= {DEPTH_W{1'b0}};
          end else if (op_end && (depth_q == DEPTH_ONE)) begin
            state_q <= ST_APPLY;
          end else if (op_take) begin
            if (op_begin) begin
              depth_q <= depth_q + 1'b1;
            end else if (op_end) begin
              depth_q <= depth_q - 1'b1;
            end
            rsp_valid_q  <= 1'b1;
            rsp_status_q <= TXST_OK;
            rsp_depth_q  <= op_begin ? depth_q + 1'b1 : op_end ? depth_q - 1'b1 : depth_q;
          end
        end

        ST_APPLY: begin
          if (ext_abort) begin
            state_q      <= ST_IDLE;
            depth_q      <= {DEPTH_W{1'b0}};
            rsp_valid_q  <= 1'b1;
            rsp_status_q <= TXST_ABORTED;
            rsp_depth_q  <= {DEPTH_W{1'b0}};
          end else if (ad_applied_i) begin
            state_q <= ST_OWN;
          end
        end

        ST_OWN: begin
          if (ext_abort) begin
            state_q      <= ST_IDLE;
            depth_q      <= {DEPTH_W{1'b0}};
            rsp_valid_q  <= 1'b1;
            rsp_status_q <= TXST_ABORTED;
            rsp_depth_q  <= {DEPTH_W{1'b0}};
          end else if (ready_to_commit) begin
            state_q <= ST_COMMIT;
          end
        end

        // Commit cycle. Abort requests seen here are ignored, because the
        // commit point has been decided.
        ST_COMMIT: begin
          state_q <= ST_CLEAR;
          depth_q <= {DEPTH_W{1'b0}};
        end

        // The L1 clear lands at the end of the first cycle here
        ST_CLEAR: begin
          if (clear_done) begin
            state_q      <= ST_IDLE;
            rsp_valid_q  <= 1'b1;
            rsp_status_q <= TXST_OK;
            rsp_depth_q  <= {DEPTH_W{1'b0}};
          end
        end

        default: begin
          state_q <= ST_IDLE;
          depth_q <= {DEPTH_W{1'b0}};
        end
      endcase
    end
  end

  // Ready after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Abort event
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q        <= 1'b0;
      abort_reason_q <= ABR_NONE;
      abort_code_q   <= {CODE_W{1'b0}};
      abort_retry_q  <= 1'b0;
      abort_token_q  <= 1'b0;
    end else begin
      abort_q <= abort_go;
      if (abort_go) begin
        abort_reason_q <= abort_reason;
        abort_code_q   <= abort_code;
        abort_retry_q  <= abort_retry;
        abort_token_q  <= token_ask;
      end
    end
  end

  // A/D apply and commit clears
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_q        <= 1'b0;
      commit_clear_q <= 1'b0;
      clear_seen_q   <= 1'b0;
    end else begin
      apply_q        <= (state_q == ST_RUN) && op_end && (depth_q == DEPTH_ONE) && !abort_go;
      commit_clear_q <= (state_q == ST_COMMIT);
      clear_seen_q   <= (state_q == ST_COMMIT) && ts_clear_done_i;
    end
  end

  // Conflict count and serialization token
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conflicts_q <= {CNT_W{1'b0}};
      tok_req_q   <= 1'b0;
      holder_q    <= 1'b0;
      grant_q     <= 1'b0;
      release_q   <= 1'b0;
    end else begin
      grant_q   <= tok_grant_i;
      release_q <= holder_q && (abort_go || (state_q == ST_COMMIT));

      if (state_q == ST_COMMIT) begin
        conflicts_q <= {CNT_W{1'b0}};
      end else if (conflict_abort) begin
        conflicts_q <= conflicts_next;
      end

      if (holder_q && (abort_go || (state_q == ST_COMMIT))) begin
        tok_req_q <= 1'b0;
      end else if (token_ask) begin
        tok_req_q <= 1'b1;
      end else if (grant_fell) begin
        tok_req_q <= 1'b0;
      end

      if (abort_go || (state_q == ST_COMMIT)) begin
        holder_q <= 1'b0;
      end else if (begin_holder && holder_start) begin
        holder_q <= 1'b1;
      end
    end
  end

  // Operation port. Nothing is taken in the abort cycle, so that a request
  // raised for the old transaction in that cycle cannot abort a new one.
  assign txop_ready_o = alive_q && ((state_q == ST_IDLE) || (state_q == ST_RUN))
      && !rsp_valid_q && !abort_q;
  assign txop_rsp_valid_o = rsp_valid_q;
  assign txop_rsp_status_o = rsp_status_q;
  assign txop_rsp_depth_o = rsp_depth_q;

  assign txab_valid_o = abort_q;
  assign txab_reason_o = abort_reason_q;
  assign txab_code_o = abort_code_q;
  assign txab_retry_o = abort_retry_q;
  assign txab_token_o = abort_token_q;

  // L1 and txset controls
  wire tx_active;

  assign tx_active = tx_live || (state_q == ST_COMMIT);

  assign l1_active_o = tx_active;
  assign l1_hold_o = (state_q == ST_COMMIT) || (state_q == ST_CLEAR);
  assign l1_commit_o = commit_clear_q;
  assign l1_abort_o = abort_q;

  assign ts_active_o = tx_active;
  assign ts_abort_o = abort_q;
  assign ts_hold_o = ready_to_commit || (state_q == ST_COMMIT);
  assign ts_commit_o = (state_q == ST_COMMIT);
  assign ts_holder_o = holder_q;

  assign ad_apply_o = apply_q;

  assign tok_req_o = tok_req_q;
  assign tok_release_o = release_q;

endmodule
