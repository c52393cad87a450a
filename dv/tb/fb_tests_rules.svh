class fb_tests_rules extends fb_tests_link;
  function new(fb_env env);
    super.new(env);
  endfunction

  task automatic run_rules(string name);
    case (name)
      default: tb_fail($sformatf("no test named %s", name));
    endcase
  endtask
endclass
