// Svade faults retried after software sets A or D, included in tb_top

function automatic bit is_svade_test(string name);
  return 1'b0;
endfunction

task automatic run_svade_test(string name);
  fail($sformatf("no Svade test named %s", name));
endtask
