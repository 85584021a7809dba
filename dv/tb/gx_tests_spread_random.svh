// Random spread-state tests

class gx_spread_random_tests;
  gx_env env;

  function new(gx_env env);
    this.env = env;
  endfunction

  static task start(gx_env env, string name);
    gx_spread_random_tests tests = new(env);
    tests.run(name);
  endtask

  task run(string name);
    case (name)
      "spread_random": ;
      default: env.scoreboard.note_failure($sformatf("no spread test named %s", name));
    endcase
  endtask
endclass
