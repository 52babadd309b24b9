// Top-level bench classes: home, agents, core models and scoreboard
package skh_top_env_pkg;
  import skh_tb_pkg::*;

  // Bench clock count, kept by tb_top at every rising edge
  longint unsigned cycle;

  int unsigned error_count;
  int unsigned error_limit = 20;

  function automatic void fail(string message);
    error_count++;
    $error("cycle %0d: %s", cycle, message);
    if (error_count >= error_limit) $fatal(1, "stopping after %0d errors", error_count);
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  typedef class skh_agent;

  `include "skh_space.svh"
  `include "skh_home.svh"
  `include "skh_snooper.svh"
  `include "skh_dcache.svh"
  `include "skh_scoreboard.svh"
  `include "skh_shootdown.svh"
  `include "skh_core_model.svh"
  `include "skh_tx_core.svh"
endpackage
