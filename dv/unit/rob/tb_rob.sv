// Reorder buffer unit test with a queue scoreboard
module tb_rob;
  import dsd_pkg::*;

  localparam int TAGS = 2 * ROB_DEPTH;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RELEASE_TIMEOUT = 2000;

  logic      clk;
  logic      rst_n;
  logic      jp_flush;
  logic      upstream_idle;
  logic      rot_rob_alloc_valid;
  logic      rob_rot_alloc_ready;
  rob_meta_t rot_rob_alloc_meta;
  tag_t      rob_rot_alloc_tag;
  logic      llr_rob_valid;
  logic      rob_llr_ready;
  llr_out_t  llr_rob_result;
  logic      rob_pack_valid;
  logic      pack_rob_ready;
  release_t  rob_pack_release;
  logic      rob_idle;

  dsd_rob u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .jp_flush           (jp_flush),
      .upstream_idle      (upstream_idle),
      .rot_rob_alloc_valid(rot_rob_alloc_valid),
      .rob_rot_alloc_ready(rob_rot_alloc_ready),
      .rot_rob_alloc_meta (rot_rob_alloc_meta),
      .rob_rot_alloc_tag  (rob_rot_alloc_tag),
      .llr_rob_valid      (llr_rob_valid),
      .rob_llr_ready      (rob_llr_ready),
      .llr_rob_result     (llr_rob_result),
      .rob_pack_valid     (rob_pack_valid),
      .pack_rob_ready     (pack_rob_ready),
      .rob_pack_release   (rob_pack_release),
      .rob_idle           (rob_idle)
  );

  // Reference state
  typedef logic [MAX_LAYERS-1:0][BITS_MAX-1:0][LLR_W-1:0] lanes_t;

  int        seed;
  int        cycle;
  int        errors;
  int        next_tag;
  int        head_tag;
  int        outstanding;
  int        pending               [   $];
  rob_meta_t meta_of               [TAGS];
  bit        result_sent           [TAGS];
  bit        result_erase          [TAGS];
  lanes_t    result_llr            [TAGS];
  bit        in_flush;
  bit        flush_seen;
  bit        keep_valid;
  int        keep_tag;
  bit        close_seen;
  int        grace_cycles;

  // Stimulus controls
  int        alloc_percent;
  int        result_percent;
  int        stale_percent;
  int        ready_percent;
  int        stall_cycles;
  int        result_tag;
  bit        result_is_live;
  bit        flush_drive;
  bit        alloc_taken;
  bit        result_taken;
  bit        upstream_drive;
  bit        allow_stalls;

  // Statistics
  int        allocations;
  int        releases;
  int        erasures;
  int        stale_sent;
  int        flush_erasures;
  int        closes;
  int        full_cycles;
  int        interference_releases;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(input string message);
    errors++;
    $error("tb_rob cycle %0d: %s", cycle, message);
  endtask

  function automatic rob_meta_t random_meta();
    rob_meta_t meta;
    int        order[MAX_LAYERS];
    meta.slot = SLOT_W'($urandom);
    meta.last = ($urandom_range(0, 9) == 0);
    meta.nt   = 3'($urandom_range(1, MAX_LAYERS));
    meta.ns   = meta.nt;
    if (meta.nt > 1 && $urandom_range(0, 2) == 0) begin
      meta.ns = 3'($urandom_range(1, int'(meta.nt) - 1));
    end
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      order[layer] = layer;
      meta.layer_mod[layer] = mod_e'($urandom_range(0, 3));
    end
    // Random permutation of the layers in use; unused levels get junk. With
    // interferers the desired layers stay on levels 0 to ns - 1.
    for (int layer = int'(meta.nt) - 1; layer > 0; layer--) begin
      int pick;
      int swap;
      pick = (layer < int'(meta.ns)) ? $urandom_range(0, layer) :
          $urandom_range(int'(meta.ns), layer);
      swap = order[layer];
      order[layer] = order[pick];
      order[pick] = swap;
    end
    for (int level = 0; level < MAX_LAYERS; level++) begin
      meta.perm[level] = (level < int'(meta.nt)) ? 2'(order[level]) : 2'($urandom);
    end
    return meta;
  endfunction

  function automatic lanes_t random_lanes();
    lanes_t lanes;
    for (int level = 0; level < MAX_LAYERS; level++) begin
      for (int bit_index = 0; bit_index < BITS_MAX; bit_index++) begin
        lanes[level][bit_index] = LLR_W'($urandom);
      end
    end
    return lanes;
  endfunction

  // Release lane of layer l holds the result lane of the level k with perm[k] == l
  function automatic release_t expected_release(input int tag, input bit erase);
    release_t  record;
    rob_meta_t meta;
    meta = meta_of[tag];
    record = '0;
    record.slot = meta.slot;
    record.last = meta.last;
    record.nt = meta.nt;
    record.ns = meta.ns;
    record.layer_mod = meta.layer_mod;
    record.erase = erase;
    if (!erase) begin
      for (int level = 0; level < int'(meta.nt); level++) begin
        record.llr[meta.perm[level]] = result_llr[tag][level];
      end
    end
    return record;
  endfunction

  function automatic bit tag_is_live(input int tag);
    return ((tag - head_tag + TAGS) % TAGS) < outstanding;
  endfunction

  // Pick a tag the buffer must drop: wrong generation, released or never allocated
  function automatic int stale_tag();
    int tag;
    for (int attempt = 0; attempt < 16; attempt++) begin
      case ($urandom_range(
          0, 2
      ))
        0: tag = (head_tag + $urandom_range(0, ROB_DEPTH - 1)) ^ ROB_DEPTH;
        1: tag = head_tag - $urandom_range(1, ROB_DEPTH);
        default: tag = next_tag + $urandom_range(0, ROB_DEPTH - 1);
      endcase
      tag = (tag + TAGS) % TAGS;
      if (!tag_is_live(tag)) begin
        return tag;
      end
    end
    return -1;
  endfunction

  task automatic reset_model();
    next_tag = 0;
    head_tag = 0;
    outstanding = 0;
    pending.delete();
    foreach (result_sent[tag]) result_sent[tag] = 1'b0;
    in_flush = 1'b0;
    flush_seen = 1'b0;
    keep_valid = 1'b0;
    close_seen = 1'b0;
    grace_cycles = 2;
  endtask

  // Drive inputs after the falling edge
  task automatic drive();
    jp_flush = flush_drive;
    upstream_idle = upstream_drive;
    in_flush = flush_drive;

    if (!rot_rob_alloc_valid || alloc_taken) begin
      rot_rob_alloc_valid = ($urandom_range(1, 100) <= alloc_percent);
      rot_rob_alloc_meta  = random_meta();
    end

    if (!llr_rob_valid || result_taken) begin
      llr_rob_valid  = 1'b0;
      result_is_live = 1'b0;
      if ($urandom_range(1, 100) <= stale_percent) begin
        result_tag = stale_tag();
        if (result_tag >= 0) begin
          llr_rob_valid = 1'b1;
        end
      end else if (pending.size() != 0 && $urandom_range(1, 100) <= result_percent) begin
        int pick;
        pick = $urandom_range(0, pending.size() - 1);
        result_tag = pending[pick];
        pending.delete(pick);
        llr_rob_valid  = 1'b1;
        result_is_live = !in_flush;
      end
      llr_rob_result.tag   = tag_t'(result_tag);
      llr_rob_result.erase = ($urandom_range(0, 9) == 0);
      llr_rob_result.llr   = random_lanes();
    end

    if (stall_cycles > 0) begin
      stall_cycles--;
      pack_rob_ready = 1'b0;
    end else begin
      if (allow_stalls && $urandom_range(0, 299) == 0) begin
        stall_cycles = $urandom_range(10, 150);
      end
      pack_rob_ready = ($urandom_range(1, 100) <= ready_percent);
    end
  endtask

  // Check and update the model before the rising edge takes effect
  task automatic sample ();
    if (!in_flush && grace_cycles == 0) begin
      if (outstanding < ROB_DEPTH && !rob_rot_alloc_ready) begin
        fail($sformatf("allocation refused with %0d in flight", outstanding));
      end
    end
    if (in_flush && rob_rot_alloc_ready) begin
      fail("allocation ready during a flush");
    end
    if (grace_cycles > 0) begin
      grace_cycles--;
    end
    if (outstanding >= ROB_DEPTH) begin
      full_cycles++;
    end

    // First edge of a flush: the record on the port may keep its LLRs
    if (in_flush && !flush_seen) begin
      flush_seen = 1'b1;
      keep_valid = rob_pack_valid;
      keep_tag   = head_tag;
    end

    alloc_taken  = rot_rob_alloc_valid && rob_rot_alloc_ready;
    result_taken = llr_rob_valid && rob_llr_ready;
    if (rot_rob_alloc_valid && rob_rot_alloc_ready) begin
      if (int'(rob_rot_alloc_tag) != next_tag) begin
        fail($sformatf("allocated tag %0h, expected %0h", rob_rot_alloc_tag, next_tag));
      end
      meta_of[next_tag] = rot_rob_alloc_meta;
      result_sent[next_tag] = 1'b0;
      pending.push_back(next_tag);
      next_tag = (next_tag + 1) % TAGS;
      outstanding++;
      allocations++;
    end

    if (llr_rob_valid && rob_llr_ready) begin
      if (result_is_live) begin
        result_sent[result_tag]  = 1'b1;
        result_erase[result_tag] = llr_rob_result.erase;
        result_llr[result_tag]   = llr_rob_result.llr;
      end else begin
        stale_sent++;
      end
    end

    if (rob_pack_valid && pack_rob_ready) begin
      check_release();
    end
  endtask

  task automatic check_release();
    release_t expected;
    release_t actual;
    bit       flush_erase;
    actual = rob_pack_release;
    if (actual.close) begin
      if (!in_flush || outstanding != 0 || !upstream_idle || close_seen) begin
        fail("close record out of place");
      end
      close_seen = 1'b1;
      closes++;
      return;
    end
    if (close_seen) begin
      fail("release after the close record");
    end
    if (outstanding == 0) begin
      fail("release with nothing allocated");
      return;
    end
    flush_erase = flush_seen && !(keep_valid && head_tag == keep_tag);
    if (flush_erase) begin
      expected = expected_release(head_tag, 1'b1);
      flush_erasures++;
    end else if (!result_sent[head_tag]) begin
      fail($sformatf("tag %0h released before its result", head_tag));
      expected = expected_release(head_tag, 1'b1);
    end else begin
      expected = expected_release(head_tag, result_erase[head_tag]);
    end
    if (actual.slot != expected.slot || actual.last != expected.last ||
        actual.nt != expected.nt || actual.ns != expected.ns ||
        actual.layer_mod != expected.layer_mod || actual.erase != expected.erase) begin
      fail($sformatf("tag %0h metadata %p, expected %p", head_tag, actual, expected));
    end
    for (int layer = 0; layer < int'(expected.nt); layer++) begin
      if (actual.llr[layer] != expected.llr[layer]) begin
        fail($sformatf(
             "tag %0h layer %0d LLRs %h, expected %h",
             head_tag,
             layer,
             actual.llr[layer],
             expected.llr[layer]
             ));
      end
    end
    if (actual.erase) begin
      erasures++;
    end
    if (actual.ns < actual.nt) begin
      interference_releases++;
    end
    releases++;
    outstanding--;
    head_tag = (head_tag + 1) % TAGS;
    for (int index = 0; index < pending.size(); index++) begin
      if (pending[index] == (head_tag + TAGS - 1) % TAGS) begin
        pending.delete(index);
        break;
      end
    end
  endtask

  task automatic step();
    @(negedge clk);
    drive();
    @(posedge clk);
    cycle++;
    sample ();
  endtask

  task automatic run(input int cycles);
    repeat (cycles) step();
  endtask

  task automatic set_mix(input int alloc, input int result, input int stale, input int ready);
    alloc_percent  = alloc;
    result_percent = result;
    stale_percent  = stale;
    ready_percent  = ready;
  endtask

  // Send every missing result and wait until all is released
  task automatic drain();
    int waited;
    set_mix(0, 100, 5, 100);
    waited = 0;
    while (outstanding != 0 || rot_rob_alloc_valid || llr_rob_valid) begin
      step();
      waited++;
      if (waited > RELEASE_TIMEOUT) begin
        $fatal(1, "tb_rob: drain stuck with %0d in flight", outstanding);
      end
    end
    set_mix(0, 0, 0, 100);
    run(4);
    if (!rob_idle) begin
      fail("not idle after the drain");
    end
  endtask

  task automatic random_traffic(input int cycles);
    for (int block = 0; block < cycles; block += 200) begin
      case ($urandom_range(
          0, 3
      ))
        0: set_mix(90, 30, 5, 100);
        1: set_mix(40, 90, 10, 60);
        2: set_mix(100, 100, 0, 100);
        default:
        set_mix($urandom_range(10, 100), $urandom_range(10, 100), 5, $urandom_range(20, 100));
      endcase
      run(200);
    end
  endtask

  // Fill all 128 entries, return the results in random order, then let go
  task automatic full_buffer();
    int first_release;
    int start_releases;
    drain();
    set_mix(100, 0, 10, 0);
    allow_stalls = 1'b0;
    stall_cycles = 0;
    run(ROB_DEPTH + 60);
    if (outstanding != ROB_DEPTH) begin
      fail($sformatf("%0d entries in flight after filling, expected %0d", outstanding, ROB_DEPTH));
    end
    set_mix(0, 100, 10, 0);
    run(ROB_DEPTH + 40);
    if (pending.size() != 0 || outstanding < ROB_DEPTH) begin
      fail("results not all taken while full");
    end
    // Release rate with every result in
    set_mix(0, 0, 0, 100);
    start_releases = releases;
    first_release  = -1;
    for (int index = 0; index < 3 * ROB_DEPTH; index++) begin
      step();
      if (first_release < 0 && releases != start_releases) begin
        first_release = cycle;
      end
      if (releases - start_releases == ROB_DEPTH) begin
        break;
      end
    end
    if (releases - start_releases != ROB_DEPTH) begin
      fail("full buffer did not drain");
    end else if (cycle - first_release > ROB_DEPTH) begin
      fail($sformatf("%0d releases took %0d cycles", ROB_DEPTH, cycle - first_release + 1));
    end
    allow_stalls = 1'b1;
  endtask

  // Flush with the given fill (-1 keeps the traffic as it is); some results
  // are in and the consumer may be stalled when the flush starts
  task automatic flush(input int fill, input bit stall_first);
    int waited;
    if (fill >= 0) begin
      drain();
      set_mix(100, 0, 0, 0);
      while (outstanding < fill) begin
        step();
      end
      set_mix(0, 50, 10, stall_first ? 0 : 100);
      run(fill / 2 + 4);
      set_mix(0, 0, 0, stall_first ? 0 : 50);
      run(8);
    end

    // Results and allocations during the flush must be ignored
    flush_drive = 1'b1;
    upstream_drive = 1'b0;
    set_mix(100, 100, 20, 50);
    run($urandom_range(5, 60));
    upstream_drive = 1'b1;
    set_mix(100, 0, 0, 70);
    waited = 0;
    while (!close_seen) begin
      step();
      waited++;
      if (waited > RELEASE_TIMEOUT) begin
        $fatal(1, "tb_rob: no close record, %0d in flight", outstanding);
      end
      if (rob_idle && !close_seen) begin
        fail("idle before the close record");
      end
    end
    if (outstanding != 0) begin
      fail("close record before every entry left");
    end
    run(3);
    if (!rob_idle) begin
      fail("not idle after the close record");
    end
    run($urandom_range(1, 20));

    // End of the flush
    set_mix(0, 0, 0, 100);
    flush_drive  = 1'b0;
    grace_cycles = 2;
    step();
    flush_seen = 1'b0;
    keep_valid = 1'b0;
    close_seen = 1'b0;
    pending.delete();
  endtask

  // Reset in the middle of traffic
  task automatic mid_reset();
    set_mix(80, 50, 5, 50);
    run($urandom_range(50, 300));
    @(negedge clk);
    rst_n = 1'b0;
    rot_rob_alloc_valid = 1'b0;
    llr_rob_valid = 1'b0;
    repeat (3) @(negedge clk);
    reset_model();
    rst_n = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    allocations = 0;
    releases = 0;
    erasures = 0;
    stale_sent = 0;
    flush_erasures = 0;
    closes = 0;
    full_cycles = 0;
    interference_releases = 0;
    stall_cycles = 0;
    result_tag = 0;
    result_is_live = 1'b0;
    reset_model();
    flush_drive = 1'b0;
    upstream_drive = 1'b1;
    allow_stalls = 1'b1;
    set_mix(0, 0, 0, 0);
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    jp_flush = 1'b0;
    upstream_idle = 1'b1;
    rot_rob_alloc_valid = 1'b0;
    rot_rob_alloc_meta = '0;
    llr_rob_valid = 1'b0;
    llr_rob_result = '0;
    pack_rob_ready = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    random_traffic(4000);
    full_buffer();
    flush(ROB_DEPTH, 1'b1);
    random_traffic(2000);
    flush($urandom_range(1, ROB_DEPTH), 1'b0);
    flush(0, 1'b0);
    random_traffic(1000);
    set_mix(100, 60, 5, 80);
    run(100);
    flush(-1, 1'b0);
    mid_reset();
    random_traffic(2000);
    full_buffer();
    drain();

    $display("tb_rob: %0d allocations, %0d releases, %0d erased (%0d by flush), %0d closes,",
             allocations, releases, erasures, flush_erasures, closes);
    $display("tb_rob: %0d stale results, %0d cycles full, %0d with ns below nt, %0d errors",
             stale_sent, full_cycles, interference_releases, errors);
    if (interference_releases == 0) begin
      fail("no release with ns below nt");
    end
    if (errors != 0) begin
      $fatal(1, "tb_rob: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "tb_rob: watchdog expired");
  end

endmodule
