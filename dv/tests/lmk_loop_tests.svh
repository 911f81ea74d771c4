class lmk_loop_tests;

  static task run(input string name, input lmk_env env, output bit found);
    found = 1'b0;
    case (name)
      default: found = 1'b0;
    endcase
  endtask

endclass
