// Top-level tests of the carrier lanes.
class lane_tests extends top_tests;
  function new(top_env env, string name);
    super.new(env, name);
  endfunction

  virtual task automatic run();
    case (name)
      default: super.run();
    endcase
  endtask
endclass
