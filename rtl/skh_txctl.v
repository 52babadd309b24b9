// Per-core transaction controller
// We run the core's transaction operations with nesting flattened to depth
// seven, and turn every abort source into exactly one abort event. END at
// depth 1 has the deferred A/D updates handed to the set, waits for
// ownership, takes the commit decision a cycle ahead with the snoop check
// held, commits, and then holds the L1 until the clears have landed. SUSPEND
// parks a running transaction with its V and VMID until RESUME, and the
// suspended-abort flag remembers one that died meanwhile. Conflict aborts are
// counted toward the serialization token, and a BEGIN that needs the token is
// answered once it is granted or withdrawn.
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
    ctx_v_i,
    ctx_vmid_i,
    txab_valid_o,
    txab_reason_o,
    txab_code_o,
    txab_retry_o,
    txab_token_o,
    l1_active_o,
    l1_susp_o,
    l1_hold_o,
    l1_commit_o,
    l1_abort_o,
    l1_abort_req_i,
    l1_abort_reason_i,
    ts_active_o,
    ts_susp_o,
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
    tok_withdraw_i,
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

  // Translation context of the core
  input wire ctx_v_i;
  input wire [VMID_W-1:0] ctx_vmid_i;

  // Abort events
  output wire txab_valid_o;
  output wire [ABR_W-1:0] txab_reason_o;
  output wire [CODE_W-1:0] txab_code_o;
  output wire txab_retry_o;
  output wire txab_token_o;

  // L1 TLB controls
  output wire l1_active_o;
  output wire l1_susp_o;
  output wire l1_hold_o;
  output wire l1_commit_o;
  output wire l1_abort_o;
  input wire l1_abort_req_i;
  input wire [ABR_W-1:0] l1_abort_reason_i;

  // Transaction set controls
  output wire ts_active_o;
  output wire ts_susp_o;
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
  input wire tok_withdraw_i;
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
  localparam [ST_W-1:0] ST_SUSP = 3'd7;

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
  reg                ts_abort_q;
  reg                ts_active_q;
  reg                ts_susp_q;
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
  reg                release_q;

  reg                flag_q;
  reg                rec_v_q;
  reg  [ VMID_W-1:0] rec_vmid_q;

  // Abort sources outside the operation port
  wire tx_live;
  wire ext_abort;
  reg [ABR_W-1:0] ext_reason;

  assign tx_live = (state_q == ST_RUN) || (state_q == ST_APPLY) || (state_q == ST_OWN)
      || (state_q == ST_SUSP);
  assign ext_abort = tx_live && (ts_abort_req_i || l1_abort_req_i || ad_abort_req_i);

  // One reason when sources meet. The txset goes first, so that a conflict
  // always reaches the token counter, then the L1, then the A/D log, then the
  // core's own operation.
  always @(*) begin
    if (ts_abort_req_i) begin
      ext_reason = ts_abort_reason_i;
    end else if (l1_abort_req_i) begin
      ext_reason = l1_abort_reason_i;
    end else begin
      ext_reason = ad_abort_reason_i;
    end
  end

  // Commit decision from registered txset state. ts_hold_o follows
  // ts_owned_i and ts_vrd_pending_i in the same cycle, so both must come
  // straight from txset registers to avoid a loop through the snoop hold.
  wire ready_to_commit;
  wire clear_done;

  assign ready_to_commit = (state_q == ST_OWN) && ts_owned_i && !ts_vrd_pending_i;
  assign clear_done = clear_seen_q || ts_clear_done_i;

  // Token
  wire token_wait;
  wire begin_holder;
  wire [CNT_W-1:0] conflicts_next;

  assign token_wait = tok_req_q && !tok_withdraw_i;
  assign begin_holder = tok_req_q && tok_grant_i;
  assign conflicts_next = (conflicts_q == CNT_MAX) ? CNT_MAX : conflicts_q + 1'b1;

  // Suspended context
  // RESUME compares the context of its own cycle with the one recorded at
  // SUSPEND. The compare goes into the operation decode, so the context
  // inputs reach the flops through one compare and the same mux as the
  // operation port.
  wire ctx_same = (ctx_v_i == rec_v_q) && (ctx_vmid_i == rec_vmid_q);

  // Next state for each kind of operation
  // Each kind is worked out from registers and unit inputs alone, and the
  // decoded operation picks one of them last. So the operation port reaches
  // the flops through its decode and one mux, not through the whole state
  // machine.
  localparam KINDS = 8;
  localparam K_NONE = 0;
  localparam K_BEGIN = 1;
  localparam K_END = 2;
  localparam K_ABORT = 3;
  localparam K_TEST = 4;
  localparam K_SUSPEND = 5;
  localparam K_RESUME = 6;
  localparam K_RESUME_OTHER = 7;
  localparam NEXT_W = ST_W + 2 * DEPTH_W + TXST_W + CNT_W + 7;

  wire [NEXT_W-1:0] next_of_kind[0:KINDS-1];

  genvar kind;
  generate
    for (kind = 0; kind < KINDS; kind = kind + 1) begin : g_kind
      wire kind_take = (kind != K_NONE);
      wire kind_begin = (kind == K_BEGIN);
      wire kind_end = (kind == K_END);
      wire kind_abort = (kind == K_ABORT);
      wire kind_suspend = (kind == K_SUSPEND);
      wire kind_resume = (kind == K_RESUME) || (kind == K_RESUME_OTHER);
      wire kind_other = (kind == K_RESUME_OTHER);

      wire running = (state_q == ST_RUN);
      wire suspended = (state_q == ST_SUSP);
      wire nest_abort = running && kind_begin && (depth_q == DEPTH_TOP);
      wire own_abort = (running && (kind_abort || nest_abort)) || (suspended && (kind_abort || kind_other));
      wire abort_go = ext_abort || own_abort;
      wire suspend_go = running && kind_suspend && !abort_go;

      // Only an abort from outside can give a conflict
      wire [ABR_W-1:0] abort_reason = ext_abort ? ext_reason : ABR_NONE;

      // The holder returns its token when it aborts or suspends, so its
      // conflicts are not counted. A grant withdrawn before a BEGIN took it
      // drops the request too, whether or not we ever saw it, so the next
      // BEGIN does not wait for a grant that will never come.
      wire holder_start = (state_q == ST_TOKEN) || ((state_q == ST_IDLE) && kind_begin);
      wire conflict_abort = abort_go && !holder_q && (abort_reason == ABR_CONFLICT);
      wire token_ask = conflict_abort && (cfg_tok_thr_i != {CNT_W{1'b0}})
          && (conflicts_next >= cfg_tok_thr_i);
      wire holder_drop = abort_go || suspend_go || (state_q == ST_COMMIT);
      wire holder_end = holder_q && holder_drop;

      // State, depth and answers
      reg [ST_W-1:0] state;
      reg [DEPTH_W-1:0] depth;
      reg rsp_valid;
      reg [TXST_W-1:0] rsp_status;
      reg [DEPTH_W-1:0] rsp_depth;

      always @(*) begin
        state      = state_q;
        depth      = depth_q;
        rsp_valid  = 1'b0;
        rsp_status = rsp_status_q;
        rsp_depth  = rsp_depth_q;

        case (state_q)
          ST_IDLE: begin
            if (kind_begin) begin
              if (token_wait && !tok_grant_i) begin
                state = ST_TOKEN;
              end else begin
                state      = ST_RUN;
                depth      = DEPTH_ONE;
                rsp_valid  = 1'b1;
                rsp_status = TXST_OK;
                rsp_depth  = DEPTH_ONE;
              end
            end else if (kind_take) begin
              rsp_valid = 1'b1;
              rsp_depth = {DEPTH_W{1'b0}};
              if (kind == K_TEST) begin
                rsp_status = TXST_OK;
              end else if ((kind == K_RESUME) && flag_q) begin
                rsp_status = TXST_ABORTED;
              end else begin
                rsp_status = TXST_NOT_IN_TX;
              end
            end
          end

          // A withdrawal lets the waiting BEGIN run without the token
          ST_TOKEN: begin
            if (tok_grant_i || tok_withdraw_i) begin
              state      = ST_RUN;
              depth      = DEPTH_ONE;
              rsp_valid  = 1'b1;
              rsp_status = TXST_OK;
              rsp_depth  = DEPTH_ONE;
            end
          end

          // An operation that meets an abort is answered aborted, except ABORT
          // and TEST, which are answered OK at depth 0 as if the abort came
          // first.
          ST_RUN: begin
            if (abort_go) begin
              state      = ST_IDLE;
              depth      = {DEPTH_W{1'b0}};
              rsp_valid  = kind_take;
              rsp_status = (kind_abort || (kind == K_TEST)) ? TXST_OK : TXST_ABORTED;
              rsp_depth  = {DEPTH_W{1'b0}};
            end else if (kind_end && (depth_q == DEPTH_ONE)) begin
              state = ST_APPLY;
            end else if (kind_take) begin
              if (kind_begin) begin
                depth = depth_q + 1'b1;
              end else if (kind_end) begin
                depth = depth_q - 1'b1;
              end else if (kind_suspend) begin
                state = ST_SUSP;
              end
              rsp_valid  = 1'b1;
              rsp_status = kind_resume ? TXST_NOT_IN_TX : TXST_OK;
              rsp_depth  = depth;
            end
          end

          // RESUME in another context aborts with the suspend rule and is
          // answered as if no transaction had been there.
          ST_SUSP: begin
            if (abort_go) begin
              state      = ST_IDLE;
              depth      = {DEPTH_W{1'b0}};
              rsp_valid  = kind_take;
              rsp_depth  = {DEPTH_W{1'b0}};
              if (kind_abort || (kind == K_TEST)) begin
                rsp_status = TXST_OK;
              end else if (kind_other && !ext_abort) begin
                rsp_status = TXST_NOT_IN_TX;
              end else begin
                rsp_status = TXST_ABORTED;
              end
            end else if (kind == K_RESUME) begin
              state      = ST_RUN;
              rsp_valid  = 1'b1;
              rsp_status = TXST_OK;
              rsp_depth  = depth_q;
            end else if (kind_take) begin
              rsp_valid  = 1'b1;
              rsp_status = TXST_SUSPENDED;
              rsp_depth  = depth_q;
            end
          end

          ST_APPLY: begin
            if (ext_abort) begin
              state      = ST_IDLE;
              depth      = {DEPTH_W{1'b0}};
              rsp_valid  = 1'b1;
              rsp_status = TXST_ABORTED;
              rsp_depth  = {DEPTH_W{1'b0}};
            end else if (ad_applied_i) begin
              state = ST_OWN;
            end
          end

          ST_OWN: begin
            if (ext_abort) begin
              state      = ST_IDLE;
              depth      = {DEPTH_W{1'b0}};
              rsp_valid  = 1'b1;
              rsp_status = TXST_ABORTED;
              rsp_depth  = {DEPTH_W{1'b0}};
            end else if (ready_to_commit) begin
              state = ST_COMMIT;
            end
          end

          // Commit cycle. Abort requests seen here are ignored, because the
          // commit point has been decided.
          ST_COMMIT: begin
            state = ST_CLEAR;
            depth = {DEPTH_W{1'b0}};
          end

          // The L1 clear lands at the end of the first cycle here
          ST_CLEAR: begin
            if (clear_done) begin
              state      = ST_IDLE;
              rsp_valid  = 1'b1;
              rsp_status = TXST_OK;
              rsp_depth  = {DEPTH_W{1'b0}};
            end
          end

          default: begin
            state = ST_IDLE;
            depth = {DEPTH_W{1'b0}};
          end
        endcase
      end

      // Suspended-abort flag
      // A suspend-rule abort comes from a request taken while suspended. It
      // can reach us after a RESUME in the request's cycle, and still sets
      // the flag, because the request was answered aborted.
      wire rec_take = running && kind_suspend;
      wire flag_clear = (kind_resume && (!running || abort_go)) || (kind_abort && !running);
      wire flag_set = abort_go && (rec_take || (ext_abort && (suspended || ext_reason == ABR_SUSPEND)));
      wire flag = !flag_clear && (flag_set || flag_q);

      // A/D apply, conflict count and token request
      wire apply = running && kind_end && (depth_q == DEPTH_ONE) && !abort_go;
      reg [CNT_W-1:0] conflicts;
      reg tok_req;
      reg holder;

      always @(*) begin
        if (state_q == ST_COMMIT) begin
          conflicts = {CNT_W{1'b0}};
        end else if (conflict_abort) begin
          conflicts = conflicts_next;
        end else begin
          conflicts = conflicts_q;
        end

        if (holder_end) begin
          tok_req = 1'b0;
        end else if (token_ask) begin
          tok_req = 1'b1;
        end else if (tok_withdraw_i) begin
          tok_req = 1'b0;
        end else begin
          tok_req = tok_req_q;
        end

        if (holder_drop) begin
          holder = 1'b0;
        end else if (begin_holder && holder_start) begin
          holder = 1'b1;
        end else begin
          holder = holder_q;
        end
      end

      assign next_of_kind[kind] = {
        state,
        depth,
        rsp_valid,
        rsp_status,
        rsp_depth,
        apply,
        conflicts,
        tok_req,
        holder,
        holder_end,
        flag,
        rec_take
      };
    end
  endgenerate

  // Operation pick. The reserved codes are taken as TEST.
  wire op_take;
  wire op_resume;
  wire [KINDS-1:0] op_kind;
  integer k;
  reg [NEXT_W-1:0] next;

  assign op_take = txop_valid_i && txop_ready_o;
  assign op_resume = op_take && (txop_op_i == TXOP_RESUME);
  assign op_kind[K_NONE] = !op_take;
  assign op_kind[K_BEGIN] = op_take && (txop_op_i == TXOP_BEGIN);
  assign op_kind[K_END] = op_take && (txop_op_i == TXOP_END);
  assign op_kind[K_ABORT] = op_take && (txop_op_i == TXOP_ABORT);
  assign op_kind[K_TEST] = op_take && ((txop_op_i == TXOP_TEST) || (txop_op_i > TXOP_RESUME));
  assign op_kind[K_SUSPEND] = op_take && (txop_op_i == TXOP_SUSPEND);
  assign op_kind[K_RESUME] = op_resume && ctx_same;
  assign op_kind[K_RESUME_OTHER] = op_resume && !ctx_same;

  always @(*) begin
    next = {NEXT_W{1'b0}};
    for (k = 0; k < KINDS; k = k + 1) begin
      if (op_kind[k]) begin
        next = next | next_of_kind[k];
      end
    end
  end

  wire [ST_W-1:0] state_next;
  wire [DEPTH_W-1:0] depth_next;
  wire rsp_valid_next;
  wire [TXST_W-1:0] rsp_status_next;
  wire [DEPTH_W-1:0] rsp_depth_next;
  wire apply_next;
  wire [CNT_W-1:0] conflicts_kept;
  wire tok_req_next;
  wire holder_next;
  wire release_next;
  wire flag_next;
  wire rec_next;

  assign {
    state_next,
    depth_next,
    rsp_valid_next,
    rsp_status_next,
    rsp_depth_next,
    apply_next,
    conflicts_kept,
    tok_req_next,
    holder_next,
    release_next,
    flag_next,
    rec_next
  } = next;

  // Abort event
  // An abort from outside the port gives the same event for every operation,
  // and each of the three own aborts belongs to one operation code. We
  // register the fields of an own abort from the port whether or not it is
  // valid, and a flag that says it was taken picks them over the held event
  // at the outputs, so txop_valid_i and the context reach one flop each.
  wire ext_retry = (ext_reason == ABR_CONFLICT) || (ext_reason == ABR_SHOOTDOWN)
      || (ext_reason == ABR_AD_CONFLICT) || (ext_reason == ABR_SUSPEND);
  wire ext_token = !holder_q && (ext_reason == ABR_CONFLICT) && (cfg_tok_thr_i != {CNT_W{1'b0}})
      && (conflicts_next >= cfg_tok_thr_i);
  wire own_ready = !ext_abort && txop_ready_o;
  wire own_explicit = (txop_op_i == TXOP_ABORT) && ((state_q == ST_RUN) || (state_q == ST_SUSP));
  wire own_nest = (txop_op_i == TXOP_BEGIN) && (state_q == ST_RUN) && (depth_q == DEPTH_TOP);
  wire own_other = (txop_op_i == TXOP_RESUME) && (state_q == ST_SUSP) && !ctx_same;
  wire own_next = txop_valid_i && own_ready && (own_explicit || own_nest || own_other);

  reg own_q;
  reg [ABR_W-1:0] own_reason_q;
  reg [CODE_W-1:0] own_code_q;
  reg own_retry_q;

  wire [ABR_W-1:0] event_reason = own_q ? own_reason_q : abort_reason_q;
  wire [CODE_W-1:0] event_code = own_q ? own_code_q : abort_code_q;
  wire event_retry = own_q ? own_retry_q : abort_retry_q;
  wire event_token = !own_q && abort_token_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_q        <= 1'b0;
      own_reason_q <= ABR_NONE;
      own_code_q   <= {CODE_W{1'b0}};
      own_retry_q  <= 1'b0;
    end else begin
      own_q <= own_next;
      if (txop_op_i == TXOP_ABORT) begin
        own_reason_q <= ABR_EXPLICIT;
        own_code_q   <= txop_code_i;
        own_retry_q  <= txop_code_i[CODE_W-1];
      end else if (txop_op_i == TXOP_BEGIN) begin
        own_reason_q <= ABR_NESTING;
        own_code_q   <= {CODE_W{1'b0}};
        own_retry_q  <= 1'b0;
      end else begin
        own_reason_q <= ABR_SUSPEND;
        own_code_q   <= {CODE_W{1'b0}};
        own_retry_q  <= 1'b1;
      end
    end
  end

  // Held event, which is the last one given
  wire abort_next = ext_abort || own_next;
  wire [ABR_W-1:0] abort_reason_next = ext_abort ? ext_reason : event_reason;
  wire [CODE_W-1:0] abort_code_next = ext_abort ? {CODE_W{1'b0}} : event_code;
  wire abort_retry_next = ext_abort ? ext_retry : event_retry;
  wire abort_token_next = ext_abort ? ext_token : event_token;

  // State, answers, abort event and token registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      depth_q        <= {DEPTH_W{1'b0}};
      rsp_valid_q    <= 1'b0;
      rsp_status_q   <= TXST_OK;
      rsp_depth_q    <= {DEPTH_W{1'b0}};
      abort_q        <= 1'b0;
      abort_reason_q <= ABR_NONE;
      abort_code_q   <= {CODE_W{1'b0}};
      abort_retry_q  <= 1'b0;
      abort_token_q  <= 1'b0;
      apply_q        <= 1'b0;
      conflicts_q    <= {CNT_W{1'b0}};
      tok_req_q      <= 1'b0;
      holder_q       <= 1'b0;
      release_q      <= 1'b0;
    end else begin
      state_q        <= state_next;
      depth_q        <= depth_next;
      rsp_valid_q    <= rsp_valid_next;
      rsp_status_q   <= rsp_status_next;
      rsp_depth_q    <= rsp_depth_next;
      abort_q        <= abort_next;
      abort_reason_q <= abort_reason_next;
      abort_code_q   <= abort_code_next;
      abort_retry_q  <= abort_retry_next;
      abort_token_q  <= abort_token_next;
      apply_q        <= apply_next;
      conflicts_q    <= conflicts_kept;
      tok_req_q      <= tok_req_next;
      holder_q       <= holder_next;
      release_q      <= release_next;
    end
  end

  // Copies of the abort and active flags for the transaction set. The shared
  // abort net also reaches the L1, the L2 and the walkers, so the set gets
  // flops of its own to keep its wide answer registers off that tree.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_abort_q  <= 1'b0;
      ts_active_q <= 1'b0;
      ts_susp_q   <= 1'b0;
    end else begin
      ts_abort_q  <= abort_next;
      ts_active_q <= (state_next == ST_RUN) || (state_next == ST_APPLY) || (state_next == ST_OWN)
          || (state_next == ST_COMMIT) || (state_next == ST_SUSP);
      ts_susp_q   <= (state_next == ST_SUSP);
    end
  end

  // Suspended-abort flag and the context recorded at SUSPEND
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_q <= 1'b0;
    end else begin
      flag_q <= flag_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_v_q    <= 1'b0;
      rec_vmid_q <= {VMID_W{1'b0}};
    end else if (rec_next) begin
      rec_v_q    <= ctx_v_i;
      rec_vmid_q <= ctx_vmid_i;
    end
  end

  // Ready after reset and commit clears
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q        <= 1'b0;
      commit_clear_q <= 1'b0;
      clear_seen_q   <= 1'b0;
    end else begin
      alive_q        <= 1'b1;
      commit_clear_q <= (state_q == ST_COMMIT);
      clear_seen_q   <= (state_q == ST_COMMIT) && ts_clear_done_i;
    end
  end

  // Operation port. Nothing is taken in the abort cycle, so that a request
  // raised for the old transaction in that cycle cannot abort a new one.
  assign txop_ready_o = alive_q && ((state_q == ST_IDLE) || (state_q == ST_RUN) || (state_q == ST_SUSP))
      && !rsp_valid_q && !abort_q;
  assign txop_rsp_valid_o = rsp_valid_q;
  assign txop_rsp_status_o = rsp_status_q;
  assign txop_rsp_depth_o = rsp_depth_q;

  assign txab_valid_o = abort_q;
  assign txab_reason_o = event_reason;
  assign txab_code_o = event_code;
  assign txab_retry_o = event_retry;
  assign txab_token_o = event_token;

  // L1 and txset controls
  wire tx_active;

  assign tx_active = tx_live || (state_q == ST_COMMIT);

  assign l1_active_o = tx_active;
  assign l1_susp_o = (state_q == ST_SUSP);
  assign l1_hold_o = (state_q == ST_COMMIT) || (state_q == ST_CLEAR);
  assign l1_commit_o = commit_clear_q;
  assign l1_abort_o = abort_q;

  assign ts_active_o = ts_active_q;
  assign ts_susp_o = ts_susp_q;
  assign ts_abort_o = ts_abort_q;
  assign ts_hold_o = ready_to_commit || (state_q == ST_COMMIT);
  assign ts_commit_o = (state_q == ST_COMMIT);
  assign ts_holder_o = holder_q;

  assign ad_apply_o = apply_q;

  assign tok_req_o = tok_req_q;
  assign tok_release_o = release_q;

endmodule
