// Assertions for skh_fair
module skh_fair_chk #(
    parameter CORES = 8
) (
    clk,
    rst_n,
    tok_req_i,
    tok_release_i,
    tok_holder_i,
    tok_grant_o,
    snp_retry_take_i,
    snp_retry_ok_o,
    cfg_snp_lim_i,
    tok_held_o,
    grant_q,
    delay_run_q,
    delay_q,
    res_hits_checked,
    res_meets_pending,
    held,
    released,
    ent_valid_q,
    ent_old_q
);

  `include "skh_defs.vh"

  input logic clk;
  input logic rst_n;

  input logic [CORES-1:0] tok_req_i;
  input logic [CORES-1:0] tok_release_i;
  input logic [CORES-1:0] tok_holder_i;
  input logic [CORES-1:0] tok_grant_o;
  input logic [CORES-1:0] snp_retry_take_i;
  input logic [CORES-1:0] snp_retry_ok_o;
  input logic [CFG_SNP_LIM_W-1:0] cfg_snp_lim_i;
  input logic tok_held_o;

  input logic grant_q;
  input logic delay_run_q;
  input logic [CFG_SNP_LIM_W-1:0] delay_q;
  input logic res_hits_checked;
  input logic res_meets_pending;
  input logic held;
  input logic released;
  input logic [7:0] ent_valid_q;
  input logic [7:0] ent_old_q;

  default clocking cb @(posedge clk);
  endclocking
  // Assertions sample the asynchronous reset, which is harmless here
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Exclusivity
  a_one_grant :
  assert property ($onehot0(tok_grant_o))
  else $error("two grants at once: %b", tok_grant_o);

  a_one_holder :
  assert property ($onehot0(tok_holder_i))
  else $error("two holders at once: %b", tok_holder_i);

  a_holder_granted :
  assert property ((tok_holder_i & ~tok_grant_o) == '0)
  else $error("holder %b without the grant %b", tok_holder_i, tok_grant_o);

  // The same rule as one clocked expression, for the formal proof
  f_exclusive :
  assert property (@(posedge clk) !rst_n || ($onehot0(
      tok_grant_o
  ) && $onehot0(
      tok_holder_i
  ) && (tok_holder_i & ~tok_grant_o) == '0));

  // A holder gives the token up only by its release, in the cycle after
  // its commit or abort
  a_kept_until_release :
  assert property (($past(tok_holder_i) & ~tok_holder_i & ~tok_release_i) == '0)
  else $error("holder %b dropped without a release", $past(tok_holder_i) & ~tok_holder_i);

  // Grants and releases
  a_grant_requested :
  assert property ((tok_grant_o & ~tok_req_i & ~tok_holder_i & ~tok_release_i) == '0)
  else $error("grant %b without a request", tok_grant_o);

  a_release_by_grantee :
  assert property ((tok_release_i & ~tok_grant_o) == '0)
  else $error("release %b from a core without the grant", tok_release_i);

  a_held_status :
  assert property (tok_held_o == (|tok_holder_i))
  else $error("held status disagrees with the holders");

  // Snoop delay
  a_retry_holder_only :
  assert property ((snp_retry_take_i & ~$past(tok_holder_i)) == '0)
  else $error("RETRY from a core that does not hold the token");

  a_retry_allowed :
  assert property ((snp_retry_take_i & ~$past(snp_retry_ok_o)) == '0)
  else $error("RETRY without budget");

  a_retry_within_limit :
  assert property ((|snp_retry_take_i) && $past(delay_run_q) |-> $past(delay_q) < $past(cfg_snp_lim_i))
  else $error("RETRY at delay %0d with limit %0d", $past(delay_q), $past(cfg_snp_lim_i));

  // A finished snoop frees its table entry. The table relies on the home
  // never sending a snoop for a line before the previous one is answered, so
  // the result of a request never meets a RETRY of the same request.
  a_result_not_retried :
  assert property (!((|snp_retry_take_i) && $past(res_hits_checked)) && !res_meets_pending)
  else $error("snoop result for a request retried in the same or the previous cycle");

  // Release, at commit, abort or SUSPEND alike: it comes in the cycle the
  // grantee's holder bit falls, ends the grant, and ages every entry
  a_release_as_holder_falls :
  assert property (released |-> !held && $past(held))
  else $error("release without the holder bit falling");

  a_release_ends_grant :
  assert property (released |=> !grant_q)
  else $error("grant kept after the release");

  a_release_ages_table :
  assert property (released |=> (ent_valid_q & ~ent_old_q) == '0)
  else $error("retry entry of the released holder not aged");

  a_timer_idle_without_grant :
  assert property (!grant_q |=> !delay_run_q)
  else $error("delay timer running without a grant");

endmodule

bind skh_fair skh_fair_chk #(
    .CORES(CORES)
) u_skh_fair_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tok_req_i(tok_req_i),
    .tok_release_i(tok_release_i),
    .tok_holder_i(tok_holder_i),
    .tok_grant_o(tok_grant_o),
    .snp_retry_take_i(snp_retry_take_i),
    .snp_retry_ok_o(snp_retry_ok_o),
    .cfg_snp_lim_i(cfg_snp_lim_i),
    .tok_held_o(tok_held_o),
    .grant_q(grant_q),
    .delay_run_q(delay_run_q),
    .delay_q(delay_q),
    .res_hits_checked(res_done && (|(res_hit & cur_hit))),
    .res_meets_pending(res_done && pend && take_line_q == snp_res_line_i
        && take_src_q == snp_res_src_i),
    .held(held),
    .released(released),
    .ent_valid_q(ent_valid_q),
    .ent_old_q(ent_old_q)
);
