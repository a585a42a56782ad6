// Top-level tests of plan, superframe, record and register features.
class feature_tests extends lane_tests;
  function new(top_env env, string name);
    super.new(env, name);
  endfunction

  virtual task automatic run();
    case (name)
      default: super.run();
    endcase
  endtask
endclass
