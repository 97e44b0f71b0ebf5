  // LAYERED TESTS
  task run_layered(string test_name, output bit handled);
    handled = 1;
    case (test_name)
      "layered_basic":        test_layered_basic();
      "layered_empty":        test_layered_empty();
      "layered_last_pass":    test_layered_last_pass();
      "layered_cutoff":       test_layered_cutoff();
      "layered_soft":         test_layered_soft();
      "layered_erase":        test_layered_erase();
      "layered_alpha":        test_layered_alpha();
      "layered_switch":       test_layered_switch();
      "param4_errors":        test_param4_errors();
      "rate_2048_layered":    test_rate_2048_layered();
      "full_latency_layered": test_full_latency_layered();
      default: handled = 0;
    endcase
  endtask

  task test_layered_basic();
    sb.fail("test layered_basic is not written");
  endtask

  task test_layered_empty();
    sb.fail("test layered_empty is not written");
  endtask

  task test_layered_last_pass();
    sb.fail("test layered_last_pass is not written");
  endtask

  task test_layered_cutoff();
    sb.fail("test layered_cutoff is not written");
  endtask

  task test_layered_soft();
    sb.fail("test layered_soft is not written");
  endtask

  task test_layered_erase();
    sb.fail("test layered_erase is not written");
  endtask

  task test_layered_alpha();
    sb.fail("test layered_alpha is not written");
  endtask

  task test_layered_switch();
    sb.fail("test layered_switch is not written");
  endtask

  task test_param4_errors();
    sb.fail("test param4_errors is not written");
  endtask

  task test_rate_2048_layered();
    sb.fail("test rate_2048_layered is not written");
  endtask

  task test_full_latency_layered();
    sb.fail("test full_latency_layered is not written");
  endtask
