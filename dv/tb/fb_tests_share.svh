class fb_tests_share extends fb_tests_link;
  function new(fb_env env);
    super.new(env);
  endfunction

  task automatic run_share(string name);
    case (name)
      default: tb_fail($sformatf("no test named %s", name));
    endcase
  endtask
endclass
