// Traffic knobs of one requester
class tb_traffic;
  bit enable = 0;
  int max_out = 4;
  int max_per_class = RETRY_DEPTH;
  longint budget = -1;
  int issue_percent = 100;

  // Address pool: line k = pool_base + j * pool_stride for j below pool_size
  longint unsigned pool_base = 0;
  int pool_size = 64;
  longint unsigned pool_stride = 1;

  // Throughput runs read fresh lines from a shared counter
  bit fresh = 0;

  // Request weights, by the line's state in this cache
  int w_read_no_snp = 1;
  int w_read_once = 1;
  int w_read_clean = 1;
  int w_read_not_shared_dirty = 1;
  int w_read_shared = 3;
  int w_read_unique = 3;
  int w_upgrade = 1;
  int w_evict = 2;
  int w_write_back = 2;
  int w_write_clean = 1;
  int w_store = 4;
  int w_drop = 1;
  int w_to_uce = 1;
  int small_read_percent = 20;

  // Dataless requests, writes and exclusives, off unless a test mixes them in
  int w_clean_unique = 0;
  int w_clean_unique_excl = 0;
  int w_make_unique = 0;
  int w_clean_shared = 0;
  int w_clean_invalid = 0;
  int w_make_invalid = 0;
  int w_write_unique = 0;
  int w_excl_read = 0;
  int excl_percent = 0;
  int excl_store_percent = 0;
  int own_line_percent = 0;

  // Percentage of actions on lines that only ReadNoSnp and WriteNoSnp touch
  int w_no_snp_pool = 0;
  longint unsigned no_snp_base = (7 << 16) + 5;
  int no_snp_size = 16;

  // QoS classes (bit mask) and partitions used
  int class_mask = 4'b0001;
  int part_lo = 0;
  int part_hi = 0;

  // Percentage of PCrdGrants handed back with PCrdReturn
  int pcrd_return_percent = 0;

  // Percentage of actions on pool lines that are far atomics
  int atomic_percent = 0;

  function int pick_class();
    int c;
    do c = tb_rng::below(NUM_CLASS); while (((class_mask >> c) & 1) == 0);
    return c;
  endfunction

  function int pick_part();
    return tb_rng::range(part_lo, part_hi);
  endfunction

  // Lines of this filter set are not picked, -1 for none
  int skip_set = -1;

  function longint unsigned pick_k();
    longint unsigned k;
    do k = pool_base + longint'(tb_rng::below(pool_size)) * pool_stride;
    while (skip_set >= 0 && int'(k % SF_SETS) == skip_set);
    return k;
  endfunction
endclass
