  // CLUSTER TESTS
  task run_cluster(string test_name, output bit handled);
    handled = 1;
    case (test_name)
      "cluster_two":          test_cluster_two();
      "cluster_many":         test_cluster_many();
      "cluster_merge":        test_cluster_merge();
      "cluster_past_kstar":   test_cluster_past_kstar();
      "cluster_split_pairs":  test_cluster_split_pairs();
      "cluster_vs_cs":        test_cluster_vs_cs();
      "cluster_ties":         test_cluster_ties();
      "cluster_cutoff":       test_cluster_cutoff();
      "cluster_edges":        test_cluster_edges();
      "cluster_soft":         test_cluster_soft();
      "cluster_layered":      test_cluster_layered();
      "cluster_erase":        test_cluster_erase();
      "cluster_ue":           test_cluster_ue();
      "cluster_switch":       test_cluster_switch();
      "rate_2048_cluster":    test_rate_2048_cluster();
      "full_latency_cluster": test_full_latency_cluster();
      default: handled = 0;
    endcase
  endtask

  task test_cluster_two();
    sb.fail("test cluster_two is not written");
  endtask

  task test_cluster_many();
    sb.fail("test cluster_many is not written");
  endtask

  task test_cluster_merge();
    sb.fail("test cluster_merge is not written");
  endtask

  task test_cluster_past_kstar();
    sb.fail("test cluster_past_kstar is not written");
  endtask

  task test_cluster_split_pairs();
    sb.fail("test cluster_split_pairs is not written");
  endtask

  task test_cluster_vs_cs();
    sb.fail("test cluster_vs_cs is not written");
  endtask

  task test_cluster_ties();
    sb.fail("test cluster_ties is not written");
  endtask

  task test_cluster_cutoff();
    sb.fail("test cluster_cutoff is not written");
  endtask

  task test_cluster_edges();
    sb.fail("test cluster_edges is not written");
  endtask

  task test_cluster_soft();
    sb.fail("test cluster_soft is not written");
  endtask

  task test_cluster_layered();
    sb.fail("test cluster_layered is not written");
  endtask

  task test_cluster_erase();
    sb.fail("test cluster_erase is not written");
  endtask

  task test_cluster_ue();
    sb.fail("test cluster_ue is not written");
  endtask

  task test_cluster_switch();
    sb.fail("test cluster_switch is not written");
  endtask

  task test_rate_2048_cluster();
    sb.fail("test rate_2048_cluster is not written");
  endtask

  task test_full_latency_cluster();
    sb.fail("test full_latency_cluster is not written");
  endtask
