// RAM access records of the power tests

package sp_top_ram_watch_pkg;

  // One entry per RAM model, in the order the watchers started
  string watch_name[$];
  int watch_depth[$];
  bit watch_shutdown[$];
  longint unsigned watch_accesses[$];
  int watch_rows_written[$];
  int watch_early_reads[$];

  function automatic int watch_register(string name, int depth);
    watch_name.push_back(name);
    watch_depth.push_back(depth);
    watch_shutdown.push_back(1'b0);
    watch_accesses.push_back(0);
    watch_rows_written.push_back(0);
    watch_early_reads.push_back(0);
    return watch_name.size() - 1;
  endfunction

endpackage
