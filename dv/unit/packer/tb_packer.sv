// Output packer unit test against a byte-stream reference
module tb_packer;
  import dsd_pkg::*;

  localparam int WATCHDOG_CYCLES = 300000;
  localparam int DRAIN_TIMEOUT = 1000;

  logic                       clk;
  logic                       rst_n;
  logic                       rob_pack_valid;
  logic                       pack_rob_ready;
  release_t                   rob_pack_release;
  logic                       m_axis_llr_tvalid;
  logic                       m_axis_llr_tready;
  logic      [    AXIS_W-1:0] m_axis_llr_tdata;
  logic      [AXIS_BYTES-1:0] m_axis_llr_tkeep;
  logic                       m_axis_llr_tlast;
  logic      [ AXIS_LLRS-1:0] m_axis_llr_tuser;
  logic                       pack_jp_done_valid;
  out_done_t                  pack_jp_done;
  logic                       pack_idle;

  dsd_packer u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .rob_pack_valid    (rob_pack_valid),
      .pack_rob_ready    (pack_rob_ready),
      .rob_pack_release  (rob_pack_release),
      .m_axis_llr_tvalid (m_axis_llr_tvalid),
      .m_axis_llr_tready (m_axis_llr_tready),
      .m_axis_llr_tdata  (m_axis_llr_tdata),
      .m_axis_llr_tkeep  (m_axis_llr_tkeep),
      .m_axis_llr_tlast  (m_axis_llr_tlast),
      .m_axis_llr_tuser  (m_axis_llr_tuser),
      .pack_jp_done_valid(pack_jp_done_valid),
      .pack_jp_done      (pack_jp_done),
      .pack_idle         (pack_idle)
  );

  typedef struct packed {
    logic [AXIS_W-1:0]     data;
    logic [AXIS_BYTES-1:0] keep;
    logic                  last;
    logic [AXIS_LLRS-1:0]  user;
  } beat_t;

  // Records to send, reference byte stream and expected output
  release_t               to_send              [$];
  beat_t                  expected_beats       [$];
  out_done_t              expected_done        [$];
  logic      [       7:0] open_bytes           [$];
  bit                     open_user            [$];
  bit                     packet_has_beat;
  int                     packet_res;
  int                     packet_erased;
  logic      [SLOT_W-1:0] packet_slot;

  int                     seed;
  int                     cycle;
  int                     errors;
  int                     ready_percent;
  int                     valid_percent;
  int                     stall_cycles;
  bit                     allow_stalls;
  bit                     send_taken;
  int                     done_wait            [$];

  // Statistics
  int                     beats_out;
  int                     packets;
  int                     aborted_packets;
  int                     empty_closes;
  int                     silent_closes;
  int                     held_closes;
  int                     res_in;
  int                     erased_in;
  int                     partial_beats;
  int                     interference_res;
  int                     interference_percent;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(input string message);
    errors++;
    $error("tb_packer cycle %0d: %s", cycle, message);
  endtask

  function automatic release_t make_re(input int nt, input int mod_code, input bit erase,
                                       input bit last, input logic [SLOT_W-1:0] slot);
    release_t record;
    record = '0;
    record.slot = slot;
    record.last = last;
    record.erase = erase;
    record.nt = 3'(nt);
    record.ns = 3'(nt);
    // An interference RE sends its desired layers below ns only
    if (nt > 1 && $urandom_range(1, 100) <= interference_percent) begin
      record.ns = 3'($urandom_range(1, nt - 1));
    end
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      record.layer_mod[layer] = (mod_code < 0) ? mod_e'($urandom_range(0, 3)) : mod_e'(mod_code);
      for (int index = 0; index < BITS_MAX; index++) begin
        // Erased records carry zeros; now and then junk, which must not leak
        if (!erase || $urandom_range(0, 3) == 0) begin
          record.llr[layer][index] = LLR_W'($urandom);
        end
      end
    end
    return record;
  endfunction

  function automatic release_t make_close();
    release_t record;
    record = '0;
    record.close = 1'b1;
    record.slot = SLOT_W'($urandom);
    return record;
  endfunction

  // Reference packing
  function automatic void emit_beat(input int count, input bit last);
    beat_t beat;
    beat = '0;
    beat.last = last;
    for (int index = 0; index < count; index++) begin
      beat.data[index*8+:8] = open_bytes.pop_front();
      beat.user[index] = open_user.pop_front();
      beat.keep[index] = 1'b1;
    end
    expected_beats.push_back(beat);
    packet_has_beat = 1'b1;
  endfunction

  function automatic void end_packet(input bit aborted);
    out_done_t done;
    done.slot = packet_slot;
    done.output_res = packet_res;
    done.erased_res = packet_erased;
    done.aborted = aborted;
    expected_done.push_back(done);
    aborted_packets += int'(aborted);
    packet_has_beat = 1'b0;
    packet_res = 0;
    packet_erased = 0;
  endfunction

  function automatic void reference(input release_t record);
    if (record.close) begin
      if (open_bytes.size() != 0) begin
        held_closes++;
        emit_beat(open_bytes.size(), 1'b1);
        end_packet(1'b1);
      end else if (packet_has_beat) begin
        empty_closes++;
        emit_beat(0, 1'b1);
        end_packet(1'b1);
      end else begin
        silent_closes++;
      end
      return;
    end
    for (int layer = 0; layer < int'(record.ns); layer++) begin
      for (int index = 0; index < 2 * (int'(record.layer_mod[layer]) + 1); index++) begin
        open_bytes.push_back(record.erase ? 8'h00 : record.llr[layer][index]);
        open_user.push_back(record.erase);
      end
    end
    packet_res++;
    packet_erased += int'(record.erase);
    packet_slot = record.slot;
    interference_res += int'(record.ns < record.nt);
    res_in++;
    erased_in += int'(record.erase);
    if (record.last) begin
      while (open_bytes.size() > AXIS_BYTES) emit_beat(AXIS_BYTES, 1'b0);
      emit_beat(open_bytes.size(), 1'b1);
      end_packet(1'b0);
    end else begin
      while (open_bytes.size() >= AXIS_BYTES) emit_beat(AXIS_BYTES, 1'b0);
    end
  endfunction

  // Drive after the falling edge
  task automatic drive();
    if (!rob_pack_valid || send_taken) begin
      rob_pack_valid = 1'b0;
      if (to_send.size() != 0 && $urandom_range(1, 100) <= valid_percent) begin
        rob_pack_release = to_send.pop_front();
        rob_pack_valid   = 1'b1;
      end
    end
    if (stall_cycles > 0) begin
      stall_cycles--;
      m_axis_llr_tready = 1'b0;
    end else begin
      if (allow_stalls && $urandom_range(0, 199) == 0) begin
        stall_cycles = $urandom_range(5, 60);
      end
      m_axis_llr_tready = ($urandom_range(1, 100) <= ready_percent);
    end
  endtask

  // Check before the rising edge takes effect
  task automatic sample ();
    send_taken = rob_pack_valid && pack_rob_ready;
    if (send_taken) begin
      reference(rob_pack_release);
    end

    // The done report may trail its last beat by up to two cycles
    for (int index = 0; index < done_wait.size(); index++) begin
      done_wait[index]++;
      if (done_wait[index] > 2) begin
        fail("no done report after a last beat");
        done_wait.delete(index);
        break;
      end
    end
    if (pack_jp_done_valid) begin
      if (done_wait.size() == 0 || expected_done.size() == 0) begin
        fail("unexpected done report");
      end else begin
        out_done_t want;
        want = expected_done.pop_front();
        void'(done_wait.pop_front());
        if (pack_jp_done != want) begin
          fail($sformatf("done %p, expected %p", pack_jp_done, want));
        end
      end
    end

    if (m_axis_llr_tvalid && m_axis_llr_tready) begin
      beat_t want;
      beats_out++;
      if (expected_beats.size() == 0) begin
        fail("beat with none expected");
      end else begin
        want = expected_beats.pop_front();
        if (m_axis_llr_tkeep != want.keep || m_axis_llr_tlast != want.last ||
            m_axis_llr_tuser != want.user) begin
          fail($sformatf(
               "beat keep %h last %b user %h, expected keep %h last %b user %h",
               m_axis_llr_tkeep,
               m_axis_llr_tlast,
               m_axis_llr_tuser,
               want.keep,
               want.last,
               want.user
               ));
        end
        for (int index = 0; index < AXIS_BYTES; index++) begin
          if (want.keep[index] && m_axis_llr_tdata[index*8+:8] != want.data[index*8+:8]) begin
            fail($sformatf(
                 "byte %0d is %h, expected %h",
                 index,
                 m_axis_llr_tdata[index*8+:8],
                 want.data[index*8+:8]
                 ));
          end
        end
        if (want.last) begin
          packets++;
          done_wait.push_back(0);
          if (want.keep != '1) begin
            partial_beats++;
          end
        end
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

  task automatic run_until_drained();
    int waited;
    waited = 0;
    while (to_send.size() != 0 || rob_pack_valid || expected_beats.size() != 0 ||
           done_wait.size() != 0 || !pack_idle) begin
      step();
      waited++;
      if (send_taken || (m_axis_llr_tvalid && m_axis_llr_tready)) begin
        waited = 0;
      end
      if (waited > DRAIN_TIMEOUT) begin
        $fatal(1, "tb_packer: stuck with %0d records and %0d beats left", to_send.size(),
               expected_beats.size());
      end
    end
  endtask

  // Random packets, each closed by its last RE or by a close record
  task automatic random_packets(input int count, input int max_res);
    logic [SLOT_W-1:0] slot;
    for (int packet = 0; packet < count; packet++) begin
      int res;
      int kind;
      slot = SLOT_W'($urandom);
      res  = $urandom_range(1, max_res);
      kind = $urandom_range(0, 9);
      for (int re = 0; re < res; re++) begin
        to_send.push_back(make_re(
                          $urandom_range(
                              1, MAX_LAYERS
                          ),
                          -1,
                          $urandom_range(
                              0, 9
                          ) == 0,
                          kind < 8 && re == res - 1,
                          slot
                          ));
      end
      if (kind >= 8) begin
        to_send.push_back(make_close());
      end
      if ($urandom_range(0, 9) == 0) begin
        to_send.push_back(make_close());
      end
    end
  endtask

  // Close cases on purpose
  task automatic directed_closes();
    // LLRs held: 6 bytes open
    to_send.push_back(make_re(3, 0, 1'b0, 1'b0, 1'b1));
    to_send.push_back(make_close());
    // Nothing held after beats: 32 bytes in two REs
    to_send.push_back(make_re(2, 3, 1'b0, 1'b0, 1'b0));
    to_send.push_back(make_re(4, 1, 1'b1, 1'b0, 1'b0));
    to_send.push_back(make_close());
    // Nothing at all, right after a packet end and again on its own
    to_send.push_back(make_re(1, 2, 1'b0, 1'b1, 1'b1));
    to_send.push_back(make_close());
    to_send.push_back(make_close());
    // A last RE that ends exactly on a beat boundary
    to_send.push_back(make_re(4, 3, 1'b0, 1'b0, 1'b0));
    to_send.push_back(make_re(2, 3, 1'b0, 1'b1, 1'b0));
    // One-RE packets back to back
    for (int re = 0; re < 8; re++) begin
      to_send.push_back(make_re($urandom_range(1, 4), -1, 1'b0, 1'b1, SLOT_W'(re)));
    end
  endtask

  // Every layer count and modulation mix once, so that every layer start is used
  task automatic every_layout();
    for (int nt = 1; nt <= MAX_LAYERS; nt++) begin
      for (int mix = 0; mix < (1 << (2 * nt)); mix++) begin
        release_t record;
        record =
            make_re(nt, -1, $urandom_range(0, 7) == 0, mix == (1 << (2 * nt)) - 1, SLOT_W'(nt));
        for (int layer = 0; layer < nt; layer++) begin
          record.layer_mod[layer] = mod_e'(mix >> (2 * layer));
        end
        to_send.push_back(record);
      end
    end
  endtask

  // Every split of the layers into desired ones and interferers, with every
  // modulation mix of the desired layers
  task automatic every_interference_layout();
    for (int nt = 2; nt <= MAX_LAYERS; nt++) begin
      for (int ns = 1; ns < nt; ns++) begin
        for (int mix = 0; mix < (1 << (2 * ns)); mix++) begin
          release_t record;
          record =
              make_re(nt, -1, $urandom_range(0, 7) == 0, mix == (1 << (2 * ns)) - 1, SLOT_W'(ns));
          record.ns = 3'(ns);
          for (int layer = 0; layer < ns; layer++) begin
            record.layer_mod[layer] = mod_e'(mix >> (2 * layer));
          end
          to_send.push_back(record);
        end
      end
    end
  endtask

  // Rate with the sink always ready: one beat per cycle out, unless the
  // input limit of 16 LLRs per cycle and RE is the tighter one
  task automatic rate(input int nt, input int res);
    int first_beat;
    int start_beats;
    int beats;
    int cycles_allowed;
    run_until_drained();
    for (int re = 0; re < res; re++) begin
      to_send.push_back(make_re(nt, 3, 1'b0, re == res - 1, 1'b0));
    end
    beats = (res * nt * 8 + AXIS_BYTES - 1) / AXIS_BYTES;
    cycles_allowed = res * ((nt * 8 + AXIS_BYTES - 1) / AXIS_BYTES);
    if (cycles_allowed < beats) begin
      cycles_allowed = beats;
    end
    allow_stalls = 1'b0;
    stall_cycles = 0;
    valid_percent = 100;
    ready_percent = 100;
    start_beats = beats_out;
    first_beat = -1;
    while (beats_out - start_beats < beats) begin
      step();
      if (first_beat < 0 && beats_out != start_beats) begin
        first_beat = cycle;
      end
      if (first_beat >= 0 && cycle - first_beat > 4 * beats) begin
        break;
      end
    end
    if (beats_out - start_beats != beats) begin
      fail("rate run did not finish");
    end else if (cycle - first_beat + 1 > cycles_allowed + 2) begin
      fail($sformatf(
           "%0d beats took %0d cycles, %0d allowed",
           beats,
           cycle - first_beat + 1,
           cycles_allowed + 2
           ));
    end
    allow_stalls = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    beats_out = 0;
    packets = 0;
    aborted_packets = 0;
    empty_closes = 0;
    silent_closes = 0;
    held_closes = 0;
    res_in = 0;
    erased_in = 0;
    partial_beats = 0;
    interference_res = 0;
    interference_percent = 0;
    packet_has_beat = 1'b0;
    packet_res = 0;
    packet_erased = 0;
    packet_slot = '0;
    stall_cycles = 0;
    allow_stalls = 1'b1;
    send_taken = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    rob_pack_valid = 1'b0;
    rob_pack_release = '0;
    m_axis_llr_tready = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    valid_percent = 80;
    ready_percent = 80;
    directed_closes();
    run_until_drained();
    every_layout();
    run_until_drained();
    every_interference_layout();
    run_until_drained();

    for (int round = 0; round < 12; round++) begin
      valid_percent = $urandom_range(20, 100);
      ready_percent = $urandom_range(20, 100);
      interference_percent = (round % 2 == 1) ? 50 : 0;
      random_packets(20, (round % 3 == 0) ? 200 : 12);
      run_until_drained();
    end
    interference_percent = 0;

    rate(4, 64);
    rate(2, 64);
    rate(3, 33);
    rate(1, 40);
    to_send.push_back(make_close());
    valid_percent = 90;
    ready_percent = 70;
    directed_closes();
    random_packets(30, 20);
    to_send.push_back(make_close());
    run_until_drained();

    if (expected_done.size() != 0) begin
      fail($sformatf("%0d done reports missing", expected_done.size()));
    end
    $display("tb_packer: %0d REs (%0d erased), %0d beats, %0d packets, %0d partial last beats",
             res_in, erased_in, beats_out, packets, partial_beats);
    $display("tb_packer: %0d aborted packets, closes with LLRs held %0d, after beats %0d,",
             aborted_packets, held_closes, empty_closes);
    $display("tb_packer: closes with nothing %0d, %0d REs with ns below nt", silent_closes,
             interference_res);
    if (interference_res == 0) begin
      fail("no RE with ns below nt");
    end
    if (errors != 0) begin
      $fatal(1, "tb_packer: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "tb_packer: watchdog expired");
  end

endmodule
