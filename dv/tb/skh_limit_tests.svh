// Register and credit limits and failed fills, included in tb_top

function automatic bit is_limit_test(string name);
  return 1'b0;
endfunction

task automatic run_limit_test(string name);
  fail($sformatf("no limit test named %s", name));
endtask
