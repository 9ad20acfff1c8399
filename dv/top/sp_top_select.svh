// Test selection

// Call every test through the last class of the chain. Verilator keeps a class method as a
// function of its own, where it would inline a module task into every caller.
typedef sp_top_cover_tests all_tests;

int seed;

initial begin
  seed = 1;
  ref_model = new();
  node_rst = '1;
  cycle = 0;
  errors = 0;
  irq_expected = 0;
  watchdog_on = 0;
  store_counter = 0;
  if (!$value$plusargs("test=%s", test_name)) test_name = "top_local_read";
  void'($value$plusargs("seed=%d", seed));
  verbose = $test$plusargs("verbose");
  verbose_from = 0;
  void'($value$plusargs("trace_from=%d", verbose_from));
  void'($urandom(seed));
  ring_build = RING_EN;
  cache_size = SIZE;
  for (int n = 0; n < NODES; n++) begin
    delay_cw[n]  = $urandom_range(MAX_LINK_DELAY, 1);
    delay_ccw[n] = $urandom_range(MAX_LINK_DELAY, 1);
  end
  all_tests::configure_defaults();
  $display("test %s, seed %0d, %0d node(s), %s build, %s size", test_name, seed, NODES, pick(
           RING_EN, "ring", "standalone"), pick(LAYOUT, "layout", "full"));
  if (RING_EN && NODES == MAX_NODES) begin
    for (int n = 0; n < NODES; n++)
    $display(
        "link %0d to %0d: %0d cycles clockwise, %0d counter-clockwise",
        n,
        (n + 1) % NODES,
        delay_cw[n],
        delay_ccw[n]
    );
  end

  // Dispatch with one statement per test, so Verilator can split the test program
  test_matched = 1'b0;
  if (test_name == "top_remote_read") begin
    test_matched = 1'b1;
    all_tests::test_remote_read();
  end
  if (test_name == "top_local_read" || test_name == "top_sa_local_read") begin
    test_matched = 1'b1;
    all_tests::test_local_read();
  end
  if (test_name == "top_read_hit" || test_name == "top_sa_read_hit") begin
    test_matched = 1'b1;
    all_tests::test_read_hit();
  end
  if (test_name == "top_read_unique" || test_name == "top_sa_read_unique") begin
    test_matched = 1'b1;
    all_tests::test_read_unique();
  end
  if (test_name == "top_bank_multi" || test_name == "top_sa_bank_multi") begin
    test_matched = 1'b1;
    all_tests::test_bank_multi();
  end
  if (test_name == "top_random" || test_name == "top_random_seed2" || test_name == "top_sa_random") begin
    test_matched = 1'b1;
    all_tests::test_random();
  end
  if (test_name == "top_reset" || test_name == "top_sa_reset") begin
    test_matched = 1'b1;
    all_tests::test_reset();
  end
  if (test_name == "top_illegal_opcode") begin
    test_matched = 1'b1;
    all_tests::test_illegal_opcode();
  end
  if (test_name == "top_memory_errors" || test_name == "top_sa_memory_errors") begin
    test_matched = 1'b1;
    all_tests::test_memory_errors();
  end
  if (test_name == "top_wb_reread") begin
    test_matched = 1'b1;
    all_tests::test_wb_reread();
  end
  if (test_name == "top_sa_wb_reread") begin
    test_matched = 1'b1;
    all_tests::test_wb_reread_slow_memory();
  end
  if (test_name == "perf_hit_latency" || test_name == "perf_sa_hit_latency") begin
    test_matched = 1'b1;
    all_tests::test_hit_latency();
  end
  if (test_name == "perf_stream") begin
    test_matched = 1'b1;
    all_tests::test_stream();
  end
  if (test_name == "top_store_stream" || test_name == "top_sa_store_stream") begin
    test_matched = 1'b1;
    all_tests::test_store_stream();
  end
  if (test_name == "top_remote_dirty_read") begin
    test_matched = 1'b1;
    all_tests::test_remote_dirty_read();
  end
  if (test_name == "top_core_snoop" || test_name == "top_sa_core_snoop") begin
    test_matched = 1'b1;
    all_tests::test_core_snoop();
  end
  if (test_name == "top_upgrade_cross") begin
    test_matched = 1'b1;
    all_tests::test_upgrade_cross();
  end
  if (test_name == "top_hot_lines") begin
    test_matched = 1'b1;
    all_tests::test_hot_lines();
  end
  if (test_name == "top_core_wb_snoop" || test_name == "top_sa_core_wb_snoop") begin
    test_matched = 1'b1;
    all_tests::test_core_wb_snoop();
  end
  if (test_name == "top_clean_victim_core") begin
    test_matched = 1'b1;
    all_tests::test_clean_victim_core();
  end
  if (test_name == "top_io_basic" || test_name == "top_sa_io_basic") begin
    test_matched = 1'b1;
    all_tests::test_io_basic();
  end
  if (test_name == "top_io_partial_shared") begin
    test_matched = 1'b1;
    all_tests::test_io_partial_shared();
  end
  if (test_name == "top_io_posted_order") begin
    test_matched = 1'b1;
    all_tests::test_io_posted_order();
  end
  if (test_name == "top_regs") begin
    test_matched = 1'b1;
    all_tests::test_regs();
  end
  if (test_name == "top_io_read_rows" || test_name == "top_sa_io_read_rows") begin
    test_matched = 1'b1;
    all_tests::test_io_read_rows();
  end
  if (test_name == "top_io_write_rows" || test_name == "top_sa_io_write_rows") begin
    test_matched = 1'b1;
    all_tests::test_io_write_rows();
  end
  if (test_name == "top_io_owned_partial") begin
    test_matched = 1'b1;
    all_tests::test_io_owned_partial();
  end
  if (test_name == "top_io_partial_sharers") begin
    test_matched = 1'b1;
    all_tests::test_io_partial_sharers();
  end
  if (test_name == "top_io_posted_rounds") begin
    test_matched = 1'b1;
    all_tests::test_io_posted_rounds();
  end
  if (test_name == "top_io_retry") begin
    test_matched = 1'b1;
    all_tests::test_io_retry();
  end
  if (test_name == "top_io_bursts" || test_name == "top_sa_io_bursts") begin
    test_matched = 1'b1;
    all_tests::test_io_bursts();
  end
  if (test_name == "top_io_axi_special" || test_name == "top_sa_io_axi_special") begin
    test_matched = 1'b1;
    all_tests::test_io_axi_special();
  end
  if (test_name == "top_io_poison" || test_name == "top_sa_io_poison") begin
    test_matched = 1'b1;
    all_tests::test_io_poison();
  end
  if (test_name == "top_io_random" || test_name == "top_io_random_seed2" || test_name == "top_sa_io_random") begin
    test_matched = 1'b1;
    all_tests::test_io_random();
  end
  if (test_name == "top_io_reset" || test_name == "top_sa_io_reset") begin
    test_matched = 1'b1;
    all_tests::test_io_reset();
  end
  if (test_name == "perf_io_bandwidth" || test_name == "perf_sa_io_bandwidth") begin
    test_matched = 1'b1;
    all_tests::test_io_bandwidth();
  end
  if (test_name == "perf_ring_messages") begin
    test_matched = 1'b1;
    all_tests::test_ring_messages();
  end
  if (test_name == "perf_miss_bandwidth") begin
    test_matched = 1'b1;
    all_tests::test_miss_bandwidth(0);
  end
  if (test_name == "perf_miss_bandwidth_dirty") begin
    test_matched = 1'b1;
    all_tests::test_miss_bandwidth(1);
  end
  if (test_name == "perf_sa_miss_bandwidth") begin
    test_matched = 1'b1;
    all_tests::test_miss_bandwidth(0);
  end
  if (test_name == "perf_sa_miss_bandwidth_dirty") begin
    test_matched = 1'b1;
    all_tests::test_miss_bandwidth(1);
  end
  if (test_name == "perf_gating") begin
    test_matched = 1'b1;
    all_tests::test_gating();
  end
  if (test_name == "top_snp_shared_rows" || test_name == "top_snp_inv_rows" || test_name == "top_snp_lost_victim" || test_name == "top_snp_wb_buffer" || test_name == "top_snp_held_fill" || test_name == "top_snp_upgrade_cross" || test_name == "top_snp_backoff" || test_name == "top_snp_before_fill" || test_name == "top_snp_backinv_upgrade" || test_name == "top_snp_core_wb_race" || test_name == "top_snp_wb_credits" || test_name == "top_snp_wb_overtake" || test_name == "top_snp_set_evict" || test_name == "top_snp_random" || test_name == "top_snp_random_seed2" || test_name == "top_snp_reset" || test_name == "top_retry_starvation" || test_name == "top_random_footprint" || test_name == "top_snp_wb_full" || test_name == "top_snp_worker_slot") begin
    test_matched = 1'b1;
    all_tests::run_snoop_test(test_name);
  end
  if (test_name == "top_power_regs") begin
    test_matched = 1'b1;
    all_tests::test_power_regs();
  end
  if (test_name == "top_sa_power_regs") begin
    test_matched = 1'b1;
    all_tests::test_power_regs();
  end
  if (test_name == "top_power_handshake") begin
    test_matched = 1'b1;
    all_tests::test_power_handshake();
  end
  if (test_name == "top_sa_power_handshake") begin
    test_matched = 1'b1;
    all_tests::test_power_handshake();
  end
  if (test_name == "top_power_arbiter") begin
    test_matched = 1'b1;
    all_tests::test_power_arbiter();
  end
  if (test_name == "top_sa_power_arbiter") begin
    test_matched = 1'b1;
    all_tests::test_power_arbiter();
  end
  if (test_name == "top_way_shutdown") begin
    test_matched = 1'b1;
    all_tests::test_way_shutdown();
  end
  if (test_name == "top_sa_way_shutdown") begin
    test_matched = 1'b1;
    all_tests::test_way_shutdown();
  end
  if (test_name == "top_way_shutdown_victim") begin
    test_matched = 1'b1;
    all_tests::test_way_shutdown_victim();
  end
  if (test_name == "top_sa_way_shutdown_victim") begin
    test_matched = 1'b1;
    all_tests::test_way_shutdown_victim();
  end
  if (test_name == "top_cache_off_traffic") begin
    test_matched = 1'b1;
    all_tests::test_cache_off_traffic();
  end
  if (test_name == "top_sa_cache_off_traffic") begin
    test_matched = 1'b1;
    all_tests::test_cache_off_traffic();
  end
  if (test_name == "top_power_reset") begin
    test_matched = 1'b1;
    all_tests::test_power_reset();
  end
  if (test_name == "top_sa_power_reset") begin
    test_matched = 1'b1;
    all_tests::test_power_reset();
  end
  if (test_name == "top_gate_idle") begin
    test_matched = 1'b1;
    all_tests::test_gate_idle();
  end
  if (test_name == "top_sa_gate_idle") begin
    test_matched = 1'b1;
    all_tests::test_gate_idle();
  end
  if (test_name == "top_cache_off_rams" || test_name == "top_sa_cache_off_rams") begin
    test_matched = 1'b1;
    all_tests::test_cache_off_rams();
  end
  if (test_name == "top_err_poison" || test_name == "top_sa_err_poison") begin
    test_matched = 1'b1;
    all_tests::test_error_poison();
  end
  if (test_name == "top_err_data_ue" || test_name == "top_sa_err_data_ue") begin
    test_matched = 1'b1;
    all_tests::test_error_data_ue();
  end
  if (test_name == "top_err_dir_ue" || test_name == "top_sa_err_dir_ue") begin
    test_matched = 1'b1;
    all_tests::test_error_dir_ue();
  end
  if (test_name == "top_err_filter_ue") begin
    test_matched = 1'b1;
    all_tests::test_error_filter_ue();
  end
  if (test_name == "top_err_tag_ue" || test_name == "top_sa_err_tag_ue") begin
    test_matched = 1'b1;
    all_tests::test_error_tag_ue();
  end
  if (test_name == "top_err_corrected" || test_name == "top_sa_err_corrected") begin
    test_matched = 1'b1;
    all_tests::test_error_corrected();
  end
  if (test_name == "top_err_mem_write" || test_name == "top_sa_err_mem_write") begin
    test_matched = 1'b1;
    all_tests::test_error_mem_write();
  end
  if (test_name == "top_err_same_cycle" || test_name == "top_sa_err_same_cycle") begin
    test_matched = 1'b1;
    all_tests::test_error_same_cycle();
  end
  if (test_name == "top_err_protocol" || test_name == "top_sa_err_protocol") begin
    test_matched = 1'b1;
    all_tests::test_error_protocol();
  end
  if (test_name == "top_dir_error_shared") begin
    test_matched = 1'b1;
    all_tests::test_dir_error_shared();
  end
  if (test_name == "top_err_snoop_off") begin
    test_matched = 1'b1;
    all_tests::test_error_snoop_off();
  end
  if (test_name == "top_sa_snp_init") begin
    test_matched = 1'b1;
    all_tests::test_snoop_init();
  end
  if (test_name == "top_sa_snp_shared_reads") begin
    test_matched = 1'b1;
    all_tests::test_snoop_shared_reads();
  end
  if (test_name == "top_io_id_race" || test_name == "top_sa_io_id_race") begin
    test_matched = 1'b1;
    all_tests::test_io_id_race();
  end
  if (test_name == "top_entry_gate_idle" || test_name == "top_sa_entry_gate_idle") begin
    test_matched = 1'b1;
    all_tests::test_entry_gate_idle();
  end
  if (test_name == "top_power_write_sequence" || test_name == "top_sa_power_write_sequence") begin
    test_matched = 1'b1;
    all_tests::test_power_write_sequence();
  end
  if (test_name == "top_poison_core_wb" || test_name == "top_sa_poison_core_wb") begin
    test_matched = 1'b1;
    all_tests::test_poison_core_wb();
  end
  if (test_name == "top_poison_snoop" || test_name == "top_sa_poison_snoop") begin
    test_matched = 1'b1;
    all_tests::test_poison_snoop();
  end
  if (test_name == "top_io_poison_partial" || test_name == "top_sa_io_poison_partial") begin
    test_matched = 1'b1;
    all_tests::test_io_poison_partial();
  end
  if (test_name == "top_io_poison_partial_owned") begin
    test_matched = 1'b1;
    all_tests::test_io_poison_partial_owned();
  end
  if (test_name == "top_snp_errors" || test_name == "top_sa_snp_errors") begin
    test_matched = 1'b1;
    all_tests::test_snoop_errors();
  end
  if (test_name == "top_sa_rsp_queue_full") begin
    test_matched = 1'b1;
    all_tests::test_response_queue_full();
  end
  if (test_name == "top_sa_dirty_victim_burst") begin
    test_matched = 1'b1;
    all_tests::test_dirty_victim_burst();
  end
  if (test_name == "top_home_race_wb_reread" || test_name == "top_sa_home_race_wb_reread") begin
    test_matched = 1'b1;
    sp_top_home_race_tests::test_home_race_wb_reread();
  end
  if (test_name == "top_home_race_wb_snoop" || test_name == "top_sa_home_race_wb_snoop") begin
    test_matched = 1'b1;
    sp_top_home_race_tests::test_home_race_wb_snoop();
  end
  if (test_name == "top_home_race_rsp_burst" || test_name == "top_sa_home_race_rsp_burst") begin
    test_matched = 1'b1;
    sp_top_home_race_tests::test_home_race_rsp_burst();
  end
  if (test_name == "top_home_race_io_merge" || test_name == "top_sa_home_race_io_merge") begin
    test_matched = 1'b1;
    sp_top_home_race_tests::test_home_race_io_merge();
  end
  if (test_name == "top_home_race_filter_set") begin
    test_matched = 1'b1;
    sp_top_home_race_tests::test_home_race_filter_set();
  end
  if (test_name == "top_way_disjoint" || test_name == "top_sa_way_disjoint") begin
    test_matched = 1'b1;
    sp_top_way_tests::test_way_disjoint();
  end
  if (test_name == "top_test_enable_shared" || test_name == "top_sa_test_enable_shared") begin
    test_matched = 1'b1;
    sp_top_enable_tests::test_test_enable_shared();
  end
  if (test_name == "top_test_enable_mixed" || test_name == "top_sa_test_enable_mixed") begin
    test_matched = 1'b1;
    sp_top_enable_tests::test_test_enable_mixed();
  end
  if (test_name == "top_data_sleep" || test_name == "top_sa_data_sleep") begin
    test_matched = 1'b1;
    sp_top_sleep_tests::test_data_sleep();
  end
  if (!test_matched) begin
    tb_error($sformatf("unknown test %s", test_name));
  end
  finish_test();
end
