// Input buffer unit test at both NR: framing, sequence numbers, errors, time-out, lead, flush, reset
module tb_input_buf;
  import dsd_pkg::*;

  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int PHASE_GUARD = 400000;

  // Stream leads of the interface chapter, in REs for the samples
  localparam int SAMPLE_LEAD_DELAY = 2;
  localparam int Y_FIFO_SAMPLES = 256;
  localparam int SAMPLES_HELD = Y_FIFO_SAMPLES + 1;

  // Record checking modes
  localparam int CHECK_EXACT = 0;
  localparam int CHECK_PREFIX = 1;
  localparam int CHECK_SLOT = 2;

  // Stream mutations
  localparam int MUT_NONE = 0;
  localparam int MUT_SHORT = 1;
  localparam int MUT_LONG = 2;
  localparam int MUT_NO_TLAST = 3;
  localparam int MUT_START_INSIDE = 4;
  localparam int MUT_MISFRAME = 5;
  localparam int MUT_STALE_BEFORE = 6;
  localparam int MUT_LOST = 7;
  localparam int MUT_JUNK_BEFORE = 8;
  localparam int MUT_GAP = 9;
  localparam int MUT_LATE_START = 10;
  localparam int MUT_PAUSE = 11;
  localparam int MUT_SLOW = 12;

  typedef struct {
    logic [AXIS_W-1:0] data;
    logic last;
    logic [RX_TUSER_W-1:0] user;
    int gap;
    int after_job;
    bit timeout_gap;
    // Sender order: offered only from need_delay cycles after the other
    // stream's beat need_other was taken
    int need_other;
    int need_delay;
    // Checks: taken in the first cycle it is offered, or taken exactly
    // take_delay cycles after the other stream's beat take_after (or one
    // cycle after this stream's previous beat, whichever is later)
    bit no_stall;
    int take_after;
    int take_delay;
  } beat_s;

  typedef struct {
    logic [SEQ_W-1:0] seq;
    int symbols;
    int prbs;
    int nt;
    bit reject;
    // The descriptor's NR and the NR bit that the sender puts on each start beat
    bit nr8;
    bit chan_nr8;
    bit rx_nr8;
    int chan_mutation;
    int rx_mutation;
    int chan_at;
    int rx_at;
    int lead;
    bit lead_chan;
    int exact_code;
    int gap;
    // Age of a stale packet put before the job's own, SEQ minus its number;
    // negative draws one
    int stale_age;
    int stale_length;
  } job_s;

  typedef struct {
    group_t data;
    group_t filler;
    int mode;
    int job;
  } expect_group_s;

  typedef struct {
    rx_t data;
    int  mode;
    int  job;
  } expect_rx_s;

  typedef struct {
    logic [SLOT_W-1:0] slot;
    bit [7:0] codes;
  } expect_done_s;

  typedef struct {
    bit newer;
    bit mismatch;
    bit never;
    bit length_error;
    bit timeout;
    int records;
    int start;
    int stale;
    bit late_start;
  } stream_result_s;

  logic clk;
  logic rst_n;
  int seed;
  int errors;
  longint cycle;

  logic s_axis_chan_tvalid;
  logic s_axis_chan_tready;
  logic [AXIS_W-1:0] s_axis_chan_tdata;
  logic s_axis_chan_tlast;
  logic [CHAN_TUSER_W-1:0] s_axis_chan_tuser;
  logic s_axis_rx_tvalid;
  logic s_axis_rx_tready;
  logic [AXIS_W-1:0] s_axis_rx_tdata;
  logic s_axis_rx_tlast;
  logic [RX_TUSER_W-1:0] s_axis_rx_tuser;
  job_cfg_t [NUM_SLOTS-1:0] jp_cfg;
  logic jp_flush;
  logic jp_inbuf_valid;
  logic inbuf_jp_ready;
  logic [SLOT_W-1:0] jp_inbuf_slot;
  logic inbuf_jp_done_valid;
  in_done_t inbuf_jp_done;
  logic [TIMEOUT_W-1:0] regs_inbuf_timeout;
  logic inbuf_qr_valid;
  logic qr_inbuf_ready;
  group_t inbuf_qr_group;
  logic inbuf_rot_valid;
  logic rot_inbuf_ready;
  rx_t inbuf_rot_rx;
  logic inbuf_idle;
  logic jp_inbuf_discard;
  logic jp_inbuf_drop;
  logic [1:0] inbuf_health_stale;
  // The a-priori stream stays idle here, and input_apri tests it
  logic s_axis_apri_tready;
  logic inbuf_rot_apri_valid;
  apri_rec_t inbuf_rot_apri;
  logic inbuf_health_apri_dropped;
  logic [$clog2(AXIS_LLRS+1)-1:0] inbuf_health_apri_clamped;

  dsd_input_buf dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .s_axis_chan_tvalid       (s_axis_chan_tvalid),
      .s_axis_chan_tready       (s_axis_chan_tready),
      .s_axis_chan_tdata        (s_axis_chan_tdata),
      .s_axis_chan_tlast        (s_axis_chan_tlast),
      .s_axis_chan_tuser        (s_axis_chan_tuser),
      .s_axis_rx_tvalid         (s_axis_rx_tvalid),
      .s_axis_rx_tready         (s_axis_rx_tready),
      .s_axis_rx_tdata          (s_axis_rx_tdata),
      .s_axis_rx_tlast          (s_axis_rx_tlast),
      .s_axis_rx_tuser          (s_axis_rx_tuser),
      .s_axis_apri_tvalid       (1'b0),
      .s_axis_apri_tready       (s_axis_apri_tready),
      .s_axis_apri_tdata        ('0),
      .s_axis_apri_tkeep        ('0),
      .s_axis_apri_tlast        (1'b0),
      .s_axis_apri_tuser        ('0),
      .jp_cfg                   (jp_cfg),
      .jp_apri_cfg              ('0),
      .jp_flush                 (jp_flush),
      .jp_inbuf_valid           (jp_inbuf_valid),
      .inbuf_jp_ready           (inbuf_jp_ready),
      .jp_inbuf_slot            (jp_inbuf_slot),
      .inbuf_jp_done_valid      (inbuf_jp_done_valid),
      .inbuf_jp_done            (inbuf_jp_done),
      .regs_inbuf_timeout       (regs_inbuf_timeout),
      .jp_inbuf_discard         (jp_inbuf_discard),
      .jp_inbuf_drop            (jp_inbuf_drop),
      .inbuf_qr_valid           (inbuf_qr_valid),
      .qr_inbuf_ready           (qr_inbuf_ready),
      .inbuf_qr_group           (inbuf_qr_group),
      .inbuf_rot_valid          (inbuf_rot_valid),
      .rot_inbuf_ready          (rot_inbuf_ready),
      .inbuf_rot_rx             (inbuf_rot_rx),
      .inbuf_idle               (inbuf_idle),
      .inbuf_rot_apri_valid     (inbuf_rot_apri_valid),
      .rot_inbuf_apri_ready     (1'b0),
      .inbuf_rot_apri           (inbuf_rot_apri),
      .inbuf_health_stale       (inbuf_health_stale),
      .inbuf_health_apri_dropped(inbuf_health_apri_dropped),
      .inbuf_health_apri_clamped(inbuf_health_apri_clamped)
  );

  // Stimulus of the current phase
  beat_s chan_beats[$];
  beat_s rx_beats[$];
  job_s jobs[$];
  int chan_sent;
  int rx_sent;
  int chan_wait;
  int rx_wait;
  int model_chan_cursor;
  int model_rx_cursor;
  // A beat still on show from an earlier phase, which a job dropped without
  // draining its packet, is no beat of the current phase
  bit chan_leftover;
  bit rx_leftover;

  // Handshakes seen by the monitor, with the cycle of each
  longint monitor_cycle;
  int chan_seen;
  int rx_seen;
  longint chan_taken_at[int];
  longint rx_taken_at[int];
  int bound_waits;

  // Expected records
  expect_group_s expect_groups[$];
  expect_rx_s expect_rx[$];
  expect_done_s expect_done[$];
  int filler_seen_job_group;
  int filler_seen_job_rx;

  // Job driver
  int job_next;
  int jobs_done;
  int jobs_accepted;
  bit drivers_on;
  bit flushing;

  // Traffic shaping
  int chan_valid_percent;
  int rx_valid_percent;
  int qr_ready_percent;
  int rot_ready_percent;
  bit qr_stall;
  bit rot_stall;
  int timeout_value;
  logic [SEQ_W-1:0] seq_now;
  int code_seen[8];

  // NR of the jobs that new_job draws: percent at eight antennas, and the NR
  // of phases whose lead checks assume one NR
  int nr8_percent;
  bit phase_nr8;
  int nr8_groups;
  int nr8_samples;

  // Stale packets counted by the block and by the model, channel at index 1
  int stale_seen[2];
  int stale_expected[2];
  int stale_slack[2];
  bit stale_exact;
  int stale_total;
  int drop_stalls;
  // The last age is d = W + 1, the nearest number ahead that is stale
  int stale_ages[5] = '{1, 2, 32767, 32768, 65536 - SEQ_WINDOW - 1};
  int lost_runs[4] = '{1, SEQ_WINDOW - 1, SEQ_WINDOW, SEQ_WINDOW + 1};
  int cut_ahead[4] = '{0, 1, SEQ_WINDOW, SEQ_WINDOW + 1};

  // Drain allowances expected at the end of a job, by job index
  int allowance_expect_chan[int];
  int allowance_expect_rx[int];
  int allowance_checks;

  // Cycles from a FRAMING_ERROR judgement or a time-out to the end of the
  // job's stream input and to its done report
  longint bound_cycle;
  bit bound_open;
  bit bound_stopped;
  longint bound_start;
  int bound_stop_max;
  int bound_done_max;
  int bound_events;
  longint accept_at[int];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $fatal(1, "tb_input_buf: watchdog expired");
      end
    end
  end

  // Packet building

  function automatic beat_s make_beat(input logic [AXIS_W-1:0] data, input logic last,
                                      input logic [RX_TUSER_W-1:0] user);
    beat_s beat;
    beat.data = data;
    beat.last = last;
    beat.user = user;
    beat.gap = 0;
    beat.after_job = -1;
    beat.timeout_gap = 0;
    beat.need_other = -1;
    beat.need_delay = 0;
    beat.no_stall = 0;
    beat.take_after = -1;
    beat.take_delay = 0;
    return beat;
  endfunction

  // Packet shape at each NR: 1 + 3 NR channel beats per PRB, NR rows per
  // matrix, NR / 4 sample beats per RE
  function automatic int prb_beats(input bit nr8);
    return 1 + MATRICES_PER_PRB * (nr8 ? 8 : 4);
  endfunction

  function automatic int matrix_rows(input bit nr8);
    return nr8 ? 8 : 4;
  endfunction

  function automatic int re_beats(input bit nr8);
    return nr8 ? 2 : 1;
  endfunction

  // Channel lead: the last channel beat of a job, counted from 1 at the start
  // beat, that the block takes once it has counted the given number of REs, at
  // the phase's NR
  function automatic int chan_lead_limit(input int samples);
    int group;
    group = samples / GROUP_RES;
    if (phase_nr8) begin
      return 25 * (group / 3) + 8 * (group % 3) + 34;
    end
    return 13 * (group / 3) + 4 * (group % 3) + 31;
  endfunction

  function automatic int chan_lead_start();
    return chan_lead_limit(0);
  endfunction

  // Sample beats that the block holds with the rotation stalled
  function automatic int beats_held();
    return SAMPLES_HELD * re_beats(phase_nr8);
  endfunction

  // Samples the block must count before it takes channel beat number beat
  function automatic int samples_for_beat(input int beat);
    int samples;
    int limit;
    samples = 0;
    limit   = chan_lead_limit(samples);
    while (limit < beat) begin
      samples += GROUP_RES;
      limit = chan_lead_limit(samples);
    end
    return samples;
  endfunction

  function automatic logic [AXIS_W-1:0] random_data();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // Channel packet: header then three matrices of NR rows per PRB and symbol.
  // Headers after the first carry a random NR bit, which the block ignores.
  task automatic build_chan(input job_s job, input logic [SEQ_W-1:0] seq, output beat_s packet[$]);
    int total;
    int per_prb;
    packet.delete();
    per_prb = prb_beats(job.nr8);
    total   = job.symbols * job.prbs * per_prb;
    for (int i = 0; i < total; i++) begin
      logic [AXIS_W-1:0] data;
      logic [1:0] user;
      data = random_data();
      user = 2'b00;
      if (i % per_prb == 0) begin
        user[1] = 1'b1;
        case ($urandom % 6)
          0: data[31:0] = '0;
          1: data[31:0] = 32'($urandom % 4);
          default: ;
        endcase
        data[32] = ($urandom % 5 == 0);
        if (i == 0) begin
          data[63:48] = seq;
          data[CHAN_HEADER_NR_BIT] = job.chan_nr8;
        end
      end
      if (i == 0) begin
        user[0] = 1'b1;
      end
      packet.push_back(make_beat(data, i == total - 1, RX_TUSER_W'(user)));
    end
  endtask

  task automatic build_rx(input job_s job, input logic [SEQ_W-1:0] seq, output beat_s packet[$]);
    int total;
    packet.delete();
    total = job.symbols * job.prbs * GROUPS_PER_PRB * GROUP_RES * re_beats(job.nr8);
    for (int i = 0; i < total; i++) begin
      logic [RX_TUSER_W-1:0] user;
      user = RX_TUSER_W'($urandom) & ~RX_TUSER_W'(1);
      if (i == 0) begin
        user = {job.rx_nr8, seq, 1'b1};
      end
      packet.push_back(make_beat(random_data(), i == total - 1, user));
    end
  endtask

  // A short packet of random length with a given sequence number, and the
  // given NR bit on its start beat (random when negative)
  task automatic build_extra_packet(input bit is_chan, input logic [SEQ_W-1:0] seq,
                                    output beat_s packet[$], input int length = 0,
                                    input int nr8 = -1);
    packet.delete();
    if (length <= 0) begin
      length = 1 + $urandom % 20;
    end
    for (int i = 0; i < length; i++) begin
      logic [AXIS_W-1:0] data;
      logic [RX_TUSER_W-1:0] user;
      data = random_data();
      if (is_chan) begin
        user = RX_TUSER_W'({(i % prb_beats(phase_nr8)) == 0, i == 0});
        if (i == 0) begin
          data[63:48] = seq;
          if (nr8 >= 0) begin
            data[CHAN_HEADER_NR_BIT] = nr8[0];
          end
        end
      end else begin
        user = (i == 0) ? {(nr8 >= 0) ? nr8[0] : 1'($urandom), seq, 1'b1} :
            (RX_TUSER_W'($urandom) & ~RX_TUSER_W'(1));
      end
      packet.push_back(make_beat(data, i == length - 1, user));
    end
  endtask

  // A packet numbered number leaves no beat behind for the next phase when it
  // is stale for the phase's last job. One numbered within the window ahead of
  // that job would stay parked in the block, and one numbered as that job would
  // leave the own packets of the jobs it displaced with the sender.
  function automatic bit phase_takes(input logic [SEQ_W-1:0] number);
    logic [SEQ_W-1:0] ahead;
    ahead = number - jobs[jobs.size()-1].seq;
    return ahead > SEQ_W'(SEQ_WINDOW);
  endfunction

  function automatic bit beat_start(input beat_s beat);
    return beat.user[0];
  endfunction

  // Apply one mutation to a job's packet and append it to the stream
  task automatic append_packet(input bit is_chan, input job_s job, input int mutation, input int at,
                               input int job_index);
    beat_s packet[$];
    beat_s extra[$];
    logic [SEQ_W-1:0] seq;
    int length;
    job_s shape;
    // A sender at the other NR sends its packet at that NR
    seq = job.seq;
    shape = job;
    shape.nr8 = is_chan ? job.chan_nr8 : job.rx_nr8;
    if (is_chan) begin
      build_chan(shape, seq, packet);
    end else begin
      build_rx(shape, seq, packet);
    end
    length = packet.size();
    case (mutation)
      MUT_SHORT: begin
        int cut;
        cut = 1 + (at % (length - 1));
        while (packet.size() > cut) begin
          void'(packet.pop_back());
        end
        packet[cut-1].last = 1'b1;
      end
      MUT_LONG: begin
        packet[length-1].last = 1'b0;
        for (int i = 0; i < 1 + at % 5; i++) begin
          beat_s beat;
          beat = make_beat(random_data(), 1'b0, is_chan ? RX_TUSER_W'($urandom % 2) << 1 : '0);
          packet.push_back(beat);
        end
        packet[packet.size()-1].last = 1'b1;
      end
      MUT_NO_TLAST: begin
        packet[length-1].last = 1'b0;
      end
      MUT_START_INSIDE: begin
        int position;
        position = 1 + (at % (length - 1));
        packet[position].user[0] = 1'b1;
        if (is_chan) begin
          packet[position].data[63:48] = seq;
        end else begin
          packet[position].user[RX_TUSER_W-1:1] = seq;
        end
      end
      // On the sample stream the flipped bit of a start beat is the lowest bit
      // of its number, which must not name a job after the phase
      MUT_MISFRAME: begin
        int position;
        position = at % length;
        packet[position].user[1] = !packet[position].user[1];
        if (!is_chan && position == 0 && !phase_takes(packet[0].user[RX_TUSER_W-1:1])) begin
          packet[0].user[RX_TUSER_W-1:1] = seq - 1'b1;
        end
      end
      MUT_STALE_BEFORE: begin
        logic [SEQ_W-1:0] distance;
        // Ages 1, 2, 32,767 and 32,768, two ahead (SEQ + 2, within the window), or any but SEQ
        case (at % 6)
          0: distance = 16'd32767;
          1: distance = 16'd32768;
          2: distance = 16'd1;
          3: distance = 16'd2;
          4: distance = 16'hFFFE;
          default: distance = SEQ_W'(1 + $urandom % 65534);
        endcase
        if (job.stale_age >= 0) begin
          distance = SEQ_W'(job.stale_age);
        end
        // The next phase's model starts with nothing held in the block or
        // left with the sender, so such a packet becomes two jobs old instead
        if (!phase_takes(seq - distance)) begin
          distance = 16'd2;
        end
        build_extra_packet(is_chan, seq - distance, extra, job.stale_length);
        foreach (extra[i]) begin
          append_beat(is_chan, extra[i]);
        end
      end
      MUT_JUNK_BEFORE: begin
        for (int i = 0; i < 1 + at % 4; i++) begin
          append_beat(is_chan, make_beat(random_data(), ($urandom % 2), '0));
        end
      end
      // The gap counts from the job's acceptance at the earliest, since the
      // packet's start beat may be held while the job before still runs
      MUT_GAP: begin
        int position;
        position = 1 + (at % (length - 1));
        packet[position].gap = job.gap;
        packet[position].after_job = job_index;
        packet[position].timeout_gap = 1;
      end
      MUT_PAUSE: begin
        packet[at].gap = job.gap;
      end
      MUT_SLOW: begin
        for (int i = 1; i < length; i++) begin
          packet[i].gap = job.gap;
        end
      end
      MUT_LATE_START: begin
        packet[0].gap = job.gap;
        packet[0].after_job = job_index;
        packet[0].timeout_gap = 1;
      end
      default: ;
    endcase
    if (mutation != MUT_LOST) begin
      foreach (packet[i]) begin
        append_beat(is_chan, packet[i]);
      end
    end
  endtask

  task automatic append_beat(input bit is_chan, input beat_s beat);
    if (is_chan) begin
      chan_beats.push_back(beat);
    end else begin
      rx_beats.push_back(beat);
    end
  endtask

  function automatic beat_s get_beat(input bit is_chan, input int index);
    return is_chan ? chan_beats[index] : rx_beats[index];
  endfunction

  function automatic int stream_size(input bit is_chan);
    return is_chan ? chan_beats.size() : rx_beats.size();
  endfunction

  function automatic logic [SEQ_W-1:0] beat_seq(input bit is_chan, input beat_s beat);
    return is_chan ? beat.data[63:48] : beat.user[SEQ_W:1];
  endfunction

  // The sender's NR bit on a start beat; a channel start beat without its
  // header bit carries none
  function automatic bit beat_nr_differs(input bit is_chan, input beat_s beat, input bit nr8);
    if (is_chan) begin
      return beat.user[1] && beat.data[CHAN_HEADER_NR_BIT] != nr8;
    end
    return beat.user[RX_TUSER_NR_BIT] != nr8;
  endfunction

  // Model: drop from a beat that is taken anyway up to TLAST or the next start bit
  function automatic int drop_rest(input bit is_chan, input int index);
    beat_s beat;
    beat = get_beat(is_chan, index);
    index++;
    if (beat.last) begin
      return index;
    end
    while (index < stream_size(
        is_chan
    )) begin
      beat = get_beat(is_chan, index);
      if (beat_start(beat)) begin
        return index;
      end
      index++;
      if (beat.last) begin
        return index;
      end
    end
    return index;
  endfunction

  // Model of one stream's framing for one job. A beat offered only after a
  // later job's acceptance has not arrived while this job takes input, and a
  // beat marked with a time-out gap comes after the job timed out.
  function automatic stream_result_s model_stream(input bit is_chan, input job_s job,
                                                  input int job_index, inout int cursor);
    stream_result_s result;
    int total;
    int position;
    int index;
    int per_prb;
    int rows;
    int per_re;
    result = '{default: 0};
    per_prb = prb_beats(job.nr8);
    rows = matrix_rows(job.nr8);
    per_re = re_beats(job.nr8);
    total = job.symbols * job.prbs * (is_chan ? per_prb : GROUPS_PER_PRB * GROUP_RES * per_re);

    // Junk and stale packets ahead of the job's own packet
    forever begin
      beat_s beat;
      logic [SEQ_W-1:0] distance;
      if (cursor >= stream_size(is_chan)) begin
        result.never   = 1;
        result.timeout = 1;
        return result;
      end
      beat = get_beat(is_chan, cursor);
      if (beat.after_job > job_index) begin
        result.never   = 1;
        result.timeout = 1;
        return result;
      end
      // The job times out while it drops beats, near the marked one, and the
      // next job drops the rest
      if (beat.timeout_gap && !beat_start(beat)) begin
        result.never   = 1;
        result.timeout = 1;
        cursor++;
        return result;
      end
      if (!beat_start(beat)) begin
        cursor++;
        continue;
      end
      // d = number - SEQ: 0 is the job's, 1 to W a later job's, any other stale
      distance = beat_seq(is_chan, beat) - job.seq;
      if (distance == 0) begin
        break;
      end
      if (distance <= SEQ_W'(SEQ_WINDOW)) begin
        result.newer = 1;
        return result;
      end
      // The rest of a stale packet goes as beats without a start bit
      result.stale++;
      cursor++;
    end
    result.start = cursor;

    // A start beat that comes after the job timed out is stale for the next job
    if (get_beat(is_chan, cursor).timeout_gap) begin
      result.never = 1;
      result.timeout = 1;
      result.late_start = 1;
      cursor = drop_rest(is_chan, cursor);
      return result;
    end

    // A start beat for the other NR ends the job there. The rest of its
    // packet is dropped behind the job, within the drain allowance.
    if (beat_nr_differs(is_chan, get_beat(is_chan, cursor), job.nr8)) begin
      result.mismatch = 1;
      cursor = drop_rest(is_chan, cursor);
      return result;
    end

    // The job's own packet; a packet left open at the end of the stimulus times out
    position = 0;
    index = cursor;
    result.timeout = 1;
    while (index < stream_size(
        is_chan
    )) begin
      beat_s beat;
      beat = get_beat(is_chan, index);
      result.timeout = 0;
      if (position > 0 && beat.after_job > job_index) begin
        result.timeout = 1;
        break;
      end
      // A start bit cuts the packet, and the job judges it, since it has not
      // seen its packet's TLAST: outside the window it is stale at once
      if (position > 0 && beat_start(beat)) begin
        logic [SEQ_W-1:0] ahead;
        result.length_error = 1;
        ahead = beat_seq(is_chan, beat) - job.seq;
        if (ahead == '0 || ahead > SEQ_W'(SEQ_WINDOW)) begin
          result.stale++;
          index++;
        end
        break;
      end
      if (position > 0 && beat.timeout_gap) begin
        result.timeout = 1;
        index = drop_rest(is_chan, index);
        break;
      end
      if (position < total) begin
        if (is_chan && (beat.user[1] != (position % per_prb == 0))) begin
          result.length_error = 1;
          index = drop_rest(is_chan, index);
          break;
        end
        // A group with its last row, or a whole RE
        if (is_chan ? (position % per_prb != 0 && position % per_prb % rows == 0) :
                      (position % per_re == per_re - 1)) begin
          result.records++;
        end
        position++;
        index++;
        if (beat.last) begin
          result.length_error = (position != total);
          break;
        end
      end else begin
        result.length_error = 1;
        index++;
        if (beat.last) begin
          break;
        end
      end
      result.timeout = 1;
    end
    cursor = index;
    return result;
  endfunction

  // Expected group of a job at one position, from its packet
  function automatic group_t data_group(input job_s job, input int slot, input int start,
                                        input int group_index);
    group_t group;
    int prb_index;
    int sub;
    int header;
    prb_index = group_index / GROUPS_PER_PRB;
    sub = group_index % GROUPS_PER_PRB;
    header = start + prb_index * prb_beats(job.nr8);
    group = '0;
    group.slot = SLOT_W'(slot);
    group.nr8 = job.nr8;
    group.last = (group_index == job.symbols * job.prbs * GROUPS_PER_PRB - 1);
    group.symbol = SYM_W'(prb_index / job.prbs);
    group.prb = PRB_W'(prb_index % job.prbs);
    group.sub = SUB_W'(sub);
    group.sigma2 = chan_beats[header].data[31:0];
    group.erase[ERASE_SIGMA0] = (group.sigma2 == 0);
    group.erase[ERASE_SATURATED] = chan_beats[header].data[32];
    for (int r = 0; r < matrix_rows(job.nr8); r++) begin
      for (int l = 0; l < MAX_LAYERS; l++) begin
        if (l < job.nt) begin
          group.h[r][l] = chan_beats[header+1+matrix_rows(job.nr8)*sub+r].data[32*l+:32];
        end
      end
    end
    return group;
  endfunction

  function automatic group_t filler_group(input job_s job, input int slot, input int group_index,
                                          input bit framing);
    group_t group;
    int prb_index;
    prb_index = group_index / GROUPS_PER_PRB;
    group = '0;
    group.slot = SLOT_W'(slot);
    group.nr8 = job.nr8;
    group.last = (group_index == job.symbols * job.prbs * GROUPS_PER_PRB - 1);
    group.symbol = SYM_W'(prb_index / job.prbs);
    group.prb = PRB_W'(prb_index % job.prbs);
    group.sub = SUB_W'(group_index % GROUPS_PER_PRB);
    group.erase[framing?ERASE_FRAMING : ERASE_MISSING] = 1'b1;
    return group;
  endfunction

  // Run the model over one job and queue what the block must produce
  task automatic model_job(input int job_index);
    job_s job;
    stream_result_s chan_result;
    stream_result_s rx_result;
    int slot;
    int groups;
    bit framing;
    bit timeout;
    expect_done_s done;
    job = jobs[job_index];
    slot = job_index % NUM_SLOTS;
    chan_result = model_stream(1, job, job_index, model_chan_cursor);
    rx_result = model_stream(0, job, job_index, model_rx_cursor);
    stale_expected[1] += chan_result.stale;
    stale_expected[0] += rx_result.stale;
    if (job_index + 1 < jobs.size()) begin
      stale_expected[1] += int'(chan_result.late_start);
      stale_expected[0] += int'(rx_result.late_start);
    end
    // A job abandoned on one stream may end before its packet on the other
    // stream has started, and the next job then drops that packet as stale
    if (chan_result.newer || rx_result.newer || chan_result.timeout || rx_result.timeout ||
        chan_result.mismatch || rx_result.mismatch) begin
      stale_slack[1] += int'(!chan_result.newer && !chan_result.never);
      stale_slack[0] += int'(!rx_result.newer && !rx_result.never);
    end
    // Every RE of a job that judged a later job's packet or took a start beat
    // for the other NR is erased
    framing = chan_result.newer || rx_result.newer || chan_result.mismatch || rx_result.mismatch;
    timeout = chan_result.timeout || rx_result.timeout;
    done.slot = SLOT_W'(slot);
    done.codes = '0;
    if (chan_result.length_error || rx_result.length_error) begin
      done.codes[STATUS_LENGTH_ERROR] = 1;
    end
    if (chan_result.newer || rx_result.newer) begin
      done.codes[STATUS_FRAMING_ERROR] = 1;
    end
    if (chan_result.mismatch || rx_result.mismatch) begin
      done.codes[STATUS_NR_MISMATCH] = 1;
    end
    if (timeout) begin
      done.codes[STATUS_INPUT_TIMEOUT] = 1;
    end
    if (done.codes == 0) begin
      done.codes[STATUS_OK] = 1;
    end
    if (job.exact_code >= 0) begin
      done.codes = '0;
      done.codes[job.exact_code] = 1;
    end
    expect_done.push_back(done);
    if (job.reject) begin
      return;
    end
    groups = job.symbols * job.prbs * GROUPS_PER_PRB;
    for (int g = 0; g < groups; g++) begin
      expect_group_s entry;
      entry.job = job_index;
      entry.filler = filler_group(job, slot, g, framing);
      entry.data = entry.filler;
      if (framing || chan_result.never || rx_result.never) begin
        entry.mode = CHECK_EXACT;
      end else begin
        if (g < chan_result.records) begin
          entry.data = data_group(job, slot, chan_result.start, g);
          if (rx_result.records < GROUP_RES * (g + 1)) begin
            entry.data.erase[ERASE_MISSING] = 1'b1;
          end
        end
        entry.mode = timeout ? CHECK_PREFIX : CHECK_EXACT;
      end
      expect_groups.push_back(entry);
    end
    for (int i = 0; i < groups * GROUP_RES; i++) begin
      expect_rx_s entry;
      entry.job = job_index;
      entry.data.slot = SLOT_W'(slot);
      entry.data.nr8 = job.nr8;
      entry.data.y = '0;
      if (framing) begin
        entry.mode = CHECK_SLOT;
      end else begin
        if (!rx_result.never && i < rx_result.records) begin
          for (int r = 0; r < matrix_rows(job.nr8); r++) begin
            entry.data.y[r] = rx_beats[rx_result.start+i*re_beats(job.nr8)+r/4].data[32*(r%4)+:32];
          end
        end
        entry.mode = timeout ? CHECK_PREFIX : CHECK_EXACT;
      end
      expect_rx.push_back(entry);
    end
  endtask

  // A phase builds all its packets first and runs the model over them before
  // the drivers play them through the block
  task automatic build_phase();
    for (int j = 0; j < jobs.size(); j++) begin
      bit chan_first;
      chan_first = $urandom % 2;
      for (int s = 0; s < 2; s++) begin
        bit is_chan;
        int start_index;
        is_chan = (s == 0) ? chan_first : !chan_first;
        start_index = stream_size(is_chan);
        append_packet(is_chan, jobs[j], is_chan ? jobs[j].chan_mutation : jobs[j].rx_mutation,
                      is_chan ? jobs[j].chan_at : jobs[j].rx_at, j);
        if (jobs[j].lead > 0 && jobs[j].lead_chan != is_chan && start_index < stream_size(
                is_chan
            )) begin
          if (is_chan) begin
            chan_beats[start_index].gap += jobs[j].lead;
          end else begin
            rx_beats[start_index].gap += jobs[j].lead;
          end
        end
      end
    end
  endtask

  task automatic model_phase();
    for (int j = 0; j < jobs.size(); j++) begin
      model_job(j);
    end
  endtask

  function automatic job_s new_job(input int chan_mutation, input int rx_mutation);
    job_s job;
    job.seq = seq_now;
    job.symbols = 1 + $urandom % 3;
    job.prbs = 1 + $urandom % 4;
    if ($urandom % 8 == 0) begin
      job.symbols = 2;
      job.prbs = 12 + $urandom % 8;
    end
    job.nt = 1 + $urandom % MAX_LAYERS;
    job.reject = 0;
    job.nr8 = phase_nr8;
    if (nr8_percent > 0 && nr8_percent < 100) begin
      job.nr8 = ($urandom % 100) < nr8_percent;
    end
    job.chan_nr8 = job.nr8;
    job.rx_nr8 = job.nr8;
    job.chan_mutation = chan_mutation;
    job.rx_mutation = rx_mutation;
    job.chan_at = $urandom % 10000;
    job.rx_at = $urandom % 10000;
    job.lead = 0;
    job.lead_chan = $urandom % 2;
    job.exact_code = -1;
    job.gap = 0;
    job.stale_age = -1;
    job.stale_length = 0;
    seq_now = seq_now + 1'b1;
    return job;
  endfunction

  // Drivers

  // A beat that waits for its job's acceptance or for a beat of the other
  // stream may be offered once that has happened long enough ago. The
  // monitor's cycle is the one before the cycle that this decision drives.
  function automatic bit may_offer(input bit is_chan, input beat_s beat);
    if (jobs_accepted <= beat.after_job) begin
      return 0;
    end
    if (beat.need_other < 0) begin
      return 1;
    end
    if (is_chan) begin
      return rx_seen > beat.need_other &&
          monitor_cycle + 1 >= rx_taken_at[beat.need_other] + beat.need_delay;
    end
    return chan_seen > beat.need_other &&
        monitor_cycle + 1 >= chan_taken_at[beat.need_other] + beat.need_delay;
  endfunction

  function automatic int jitter(input int percent);
    int extra;
    extra = 0;
    while (($urandom % 100) >= percent && extra < 12) begin
      extra++;
    end
    return extra;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axis_chan_tvalid <= 1'b0;
      chan_wait = -1;
    end else if (drivers_on) begin
      if (s_axis_chan_tvalid && s_axis_chan_tready) begin
        if (chan_leftover) begin
          chan_leftover = 0;
        end else begin
          chan_sent++;
        end
        chan_wait = -1;
      end
      if (!s_axis_chan_tvalid || s_axis_chan_tready) begin
        s_axis_chan_tvalid <= 1'b0;
        if (chan_sent < chan_beats.size()) begin
          // A late packet start counts its gap from the acceptance of its job
          if (chan_wait < 0 && may_offer(1, chan_beats[chan_sent])) begin
            chan_wait = chan_beats[chan_sent].gap + jitter(chan_valid_percent);
          end
          if (chan_wait == 0) begin
            s_axis_chan_tvalid <= 1'b1;
            s_axis_chan_tdata  <= chan_beats[chan_sent].data;
            s_axis_chan_tlast  <= chan_beats[chan_sent].last;
            s_axis_chan_tuser  <= chan_beats[chan_sent].user[CHAN_TUSER_W-1:0];
          end else if (chan_wait > 0) begin
            chan_wait--;
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axis_rx_tvalid <= 1'b0;
      rx_wait = -1;
    end else if (drivers_on) begin
      if (s_axis_rx_tvalid && s_axis_rx_tready) begin
        if (rx_leftover) begin
          rx_leftover = 0;
        end else begin
          rx_sent++;
        end
        rx_wait = -1;
      end
      if (!s_axis_rx_tvalid || s_axis_rx_tready) begin
        s_axis_rx_tvalid <= 1'b0;
        if (rx_sent < rx_beats.size()) begin
          // A late packet start counts its gap from the acceptance of its job
          if (rx_wait < 0 && may_offer(0, rx_beats[rx_sent])) begin
            rx_wait = rx_beats[rx_sent].gap + jitter(rx_valid_percent);
          end
          if (rx_wait == 0) begin
            s_axis_rx_tvalid <= 1'b1;
            s_axis_rx_tdata  <= rx_beats[rx_sent].data;
            s_axis_rx_tlast  <= rx_beats[rx_sent].last;
            s_axis_rx_tuser  <= rx_beats[rx_sent].user;
          end else if (rx_wait > 0) begin
            rx_wait--;
          end
        end
      end
    end
  end

  // Handshake monitor, at the falling edge so that the drivers read its counts
  // without a race
  task automatic monitor_stream(input bit is_chan);
    beat_s beat;
    int index;
    longint expected;
    index = is_chan ? chan_seen : rx_seen;
    if (index >= stream_size(is_chan)) begin
      return;
    end
    beat = get_beat(is_chan, index);
    if (!(is_chan ? s_axis_chan_tready : s_axis_rx_tready)) begin
      if (beat.no_stall) begin
        $error("tb_input_buf: %s beat %0d offered within the lead and not taken",
               is_chan ? "channel" : "sample", index);
        errors++;
      end
      return;
    end
    if (beat.take_after >= 0) begin
      if ((is_chan ? rx_seen : chan_seen) <= beat.take_after) begin
        expected = -1;
      end else begin
        expected = (is_chan ? rx_taken_at[beat.take_after] : chan_taken_at[beat.take_after]) +
            beat.take_delay;
        if (index > 0) begin
          longint previous;
          previous = is_chan ? chan_taken_at[index-1] : rx_taken_at[index-1];
          if (previous + 1 > expected) begin
            expected = previous + 1;
          end
        end
      end
      if (monitor_cycle != expected) begin
        $error("tb_input_buf: %s beat %0d taken in cycle %0d, expected %0d",
               is_chan ? "channel" : "sample", index, monitor_cycle, expected);
        errors++;
      end
    end
    if (beat.need_other >= 0 && monitor_cycle == beat.need_delay +
            (is_chan ? rx_taken_at[beat.need_other] : chan_taken_at[beat.need_other])) begin
      bound_waits++;
    end
    if (is_chan) begin
      chan_taken_at[index] = monitor_cycle;
      chan_seen++;
    end else begin
      rx_taken_at[index] = monitor_cycle;
      rx_seen++;
    end
  endtask

  always @(negedge clk) begin
    monitor_cycle++;
    if (rst_n && drivers_on) begin
      if (s_axis_chan_tvalid && !chan_leftover) begin
        monitor_stream(1);
      end
      if (s_axis_rx_tvalid && !rx_leftover) begin
        monitor_stream(0);
      end
    end
  end

  // Job processor stand-in: the slot's parameters change only after its job is done
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jp_inbuf_valid <= 1'b0;
    end else if (jp_flush) begin
      jp_inbuf_valid <= 1'b0;
    end else if (drivers_on) begin
      if (jp_inbuf_valid && inbuf_jp_ready) begin
        accept_at[job_next] = monitor_cycle;
        jobs_accepted++;
        job_next++;
        jp_inbuf_valid <= 1'b0;
      end else if (!jp_inbuf_valid && job_next < jobs.size() && job_next - jobs_done < NUM_SLOTS &&
                   !jp_flush) begin
        int slot;
        slot = job_next % NUM_SLOTS;
        jp_cfg[slot].seq <= jobs[job_next].seq;
        jp_cfg[slot].sym_count <= SYM_W'(jobs[job_next].symbols);
        jp_cfg[slot].prb_count <= PRB_W'(jobs[job_next].prbs);
        jp_cfg[slot].nt <= 3'(jobs[job_next].nt);
        jp_cfg[slot].reject <= jobs[job_next].reject;
        jp_cfg[slot].nr8 <= jobs[job_next].nr8;
        jp_cfg[slot].t1 <= T1_W'($urandom);
        jp_cfg[slot].mod <= {MAX_LAYERS{MOD_16QAM}};
        jp_inbuf_valid <= 1'b1;
        jp_inbuf_slot <= SLOT_W'(slot);
      end
    end
  end

  // Stale packet taps, and READY during a drop
  always @(posedge clk) begin
    if (rst_n) begin
      stale_seen[1] += int'(inbuf_health_stale[0]);
      stale_seen[0] += int'(inbuf_health_stale[1]);
      stale_total += int'(inbuf_health_stale[0]) + int'(inbuf_health_stale[1]);
      if (jp_inbuf_drop && ((s_axis_chan_tvalid && !s_axis_chan_tready) ||
                            (s_axis_rx_tvalid && !s_axis_rx_tready))) begin
        drop_stalls++;
      end
    end
  end

  task automatic check_stale(input string name);
    for (int stream = 0; stream < 2; stream++) begin
      if (stale_seen[stream] < stale_expected[stream] ||
          stale_seen[stream] > stale_expected[stream] + stale_slack[stream]) begin
        $error("tb_input_buf: phase %s counted %0d %s stale packets, expected %0d to %0d", name,
               stale_seen[stream], (stream == 1) ? "channel" : "sample", stale_expected[stream],
               stale_expected[stream] + stale_slack[stream]);
        errors++;
      end
    end
  endtask

  // Done reports
  always @(posedge clk) begin
    if (rst_n && inbuf_jp_done_valid && !flushing) begin
      expect_done_s done;
      if (expect_done.size() == 0) begin
        $error("tb_input_buf: done with nothing expected");
        errors++;
      end else begin
        done = expect_done.pop_front();
        if (inbuf_jp_done.slot != done.slot || !done.codes[inbuf_jp_done.code]) begin
          $error("tb_input_buf: job %0d done slot %0d code %0d, expected slot %0d codes %b",
                 jobs_done, inbuf_jp_done.slot, inbuf_jp_done.code, done.slot, done.codes);
          errors++;
        end
        code_seen[inbuf_jp_done.code]++;
      end
      // The allowance takes the job's missing beats in the cycle after the report
      fork
        automatic int index = jobs_done;
        begin
          @(posedge clk);
          check_allowance(index);
        end
      join_none
      jobs_done++;
    end
  end

  // The allowance a job leaves comes from the interface chapter's rule, worked
  // out by the phase from its own stimulus
  task automatic check_allowance(input int job_index);
    if (allowance_expect_chan.exists(job_index)) begin
      allowance_checks++;
      if (int'(dut.u_chan_drain.allowance_q) != allowance_expect_chan[job_index]) begin
        $error("tb_input_buf: job %0d left a channel allowance of %0d, expected %0d", job_index,
               dut.u_chan_drain.allowance_q, allowance_expect_chan[job_index]);
        errors++;
      end
    end
    if (allowance_expect_rx.exists(job_index)) begin
      allowance_checks++;
      if (int'(dut.u_rx_drain.allowance_q) != allowance_expect_rx[job_index]) begin
        $error("tb_input_buf: job %0d left a sample allowance of %0d, expected %0d", job_index,
               dut.u_rx_drain.allowance_q, allowance_expect_rx[job_index]);
        errors++;
      end
    end
  endtask

  // Input end after a FRAMING_ERROR judgement or a time-out: both streams must
  // stop owing the job beats within 4 cycles
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_open <= 1'b0;
    end else begin
      bound_cycle++;
      if (!bound_open && dut.active_q && !jp_flush &&
          (dut.chan_newer || dut.rx_newer || dut.timeout_expire)) begin
        bound_open <= 1'b1;
        bound_stopped <= 1'b0;
        bound_start <= bound_cycle;
        bound_events++;
      end
      if (bound_open) begin
        if (!bound_stopped && !dut.u_chan.u_seq.accepting && !dut.u_rx.u_seq.accepting) begin
          bound_stopped <= 1'b1;
          if (bound_cycle - bound_start > bound_stop_max) begin
            bound_stop_max = int'(bound_cycle - bound_start);
          end
          if (bound_cycle - bound_start > 4) begin
            $error("tb_input_buf: job input ended %0d cycles after its framing error or time-out",
                   bound_cycle - bound_start);
            errors++;
          end
        end
        if (inbuf_jp_done_valid || jp_flush) begin
          bound_open <= 1'b0;
          if (inbuf_jp_done_valid && bound_cycle - bound_start > bound_done_max) begin
            bound_done_max = int'(bound_cycle - bound_start);
          end
        end
      end
    end
  end

  // Group sink
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qr_inbuf_ready <= 1'b0;
    end else begin
      if (inbuf_qr_valid && qr_inbuf_ready) begin
        check_group(inbuf_qr_group);
        nr8_groups += int'(inbuf_qr_group.nr8);
      end
      qr_inbuf_ready <= !qr_stall && ($urandom % 100 < qr_ready_percent);
    end
  end

  task automatic check_group(input group_t group);
    expect_group_s entry;
    bit is_data;
    bit is_filler;
    if (expect_groups.size() == 0) begin
      $error("tb_input_buf: group with nothing expected: %p", group);
      errors++;
      return;
    end
    entry   = expect_groups.pop_front();
    is_data = (group === entry.data);
    if (entry.mode == CHECK_PREFIX && entry.data !== entry.filler) begin
      group_t marked;
      marked = entry.data;
      marked.erase[ERASE_MISSING] = 1'b1;
      is_data = is_data || (group === marked);
    end
    is_filler = (group === entry.filler);
    if (entry.mode == CHECK_PREFIX) begin
      if (is_filler) begin
        filler_seen_job_group = entry.job;
      end else if (!is_data || filler_seen_job_group == entry.job) begin
        $error("tb_input_buf: job %0d group %p, expected data %p or filler", entry.job, group,
               entry.data);
        errors++;
      end
    end else if (!is_data) begin
      $error("tb_input_buf: job %0d group %p, expected %p", entry.job, group, entry.data);
      errors++;
    end
  endtask

  // Sample sink
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_inbuf_ready <= 1'b0;
    end else begin
      if (inbuf_rot_valid && rot_inbuf_ready) begin
        check_rx(inbuf_rot_rx);
        nr8_samples += int'(inbuf_rot_rx.nr8);
      end
      rot_inbuf_ready <= !rot_stall && ($urandom % 100 < rot_ready_percent);
    end
  end

  task automatic check_rx(input rx_t rx);
    expect_rx_s entry;
    if (expect_rx.size() == 0) begin
      $error("tb_input_buf: sample with nothing expected");
      errors++;
      return;
    end
    entry = expect_rx.pop_front();
    case (entry.mode)
      CHECK_SLOT: begin
        if (rx.slot != entry.data.slot || rx.nr8 != entry.data.nr8) begin
          $error("tb_input_buf: job %0d sample slot %0d NR8 %0d, expected %0d and %0d", entry.job,
                 rx.slot, rx.nr8, entry.data.slot, entry.data.nr8);
          errors++;
        end
      end
      CHECK_PREFIX: begin
        if (rx.slot != entry.data.slot || rx.nr8 != entry.data.nr8) begin
          $error("tb_input_buf: job %0d sample slot wrong", entry.job);
          errors++;
        end else if (rx.y == '0) begin
          filler_seen_job_rx = entry.job;
        end else if (rx.y != entry.data.y || filler_seen_job_rx == entry.job) begin
          $error("tb_input_buf: job %0d sample %h, expected %h or zero", entry.job, rx.y,
                 entry.data.y);
          errors++;
        end
      end
      default: begin
        if (rx !== entry.data) begin
          $error("tb_input_buf: job %0d sample %h, expected %h", entry.job, rx, entry.data);
          errors++;
        end
      end
    endcase
  endtask

  // Phase control

  task automatic clear_phase();
    chan_beats.delete();
    rx_beats.delete();
    jobs.delete();
    expect_groups.delete();
    expect_rx.delete();
    expect_done.delete();
    chan_sent = 0;
    rx_sent = 0;
    chan_wait = -1;
    rx_wait = -1;
    chan_leftover = rst_n && s_axis_chan_tvalid;
    rx_leftover = rst_n && s_axis_rx_tvalid;
    chan_seen = 0;
    rx_seen = 0;
    chan_taken_at.delete();
    rx_taken_at.delete();
    bound_waits = 0;
    model_chan_cursor = 0;
    model_rx_cursor = 0;
    job_next = 0;
    jobs_done = 0;
    jobs_accepted = 0;
    filler_seen_job_group = -1;
    filler_seen_job_rx = -1;
    stale_seen = '{0, 0};
    stale_expected = '{0, 0};
    stale_slack = '{0, 0};
    stale_exact = 1;
    allowance_expect_chan.delete();
    allowance_expect_rx.delete();
    allowance_checks = 0;
    accept_at.delete();
  endtask

  task automatic run_phase(input string name);
    build_phase();
    play_phase(name);
  endtask

  // Model and play packets that are already built
  task automatic play_phase(input string name);
    int guard;
    model_phase();
    check_leftover(name);
    drivers_on = 1;
    guard = 0;
    while (jobs_done < jobs.size() || expect_groups.size() != 0 || expect_rx.size() != 0) begin
      @(posedge clk);
      guard++;
      if (guard > PHASE_GUARD) begin
        $fatal(
            1,
            "tb_input_buf: phase %s stuck: %0d of %0d jobs done, %0d groups and %0d samples left",
            name, jobs_done, jobs.size(), expect_groups.size(), expect_rx.size());
      end
    end
    repeat (5) @(posedge clk);
    if (!inbuf_idle) begin
      $error("tb_input_buf: phase %s ends with the block not idle", name);
      errors++;
    end
    if (stale_exact) begin
      check_stale(name);
    end
    $display(
        "tb_input_buf: phase %s at NR %0d (0 mixed) passed %0d jobs, %0d and %0d stale, at cycle %0d",
        name, (nr8_percent > 0 && nr8_percent < 100) ? 0 : (phase_nr8 ? 8 : 4), jobs.size(),
        stale_seen[1], stale_seen[0], cycle);
  endtask

  // The model starts every phase with no beat held in the block or left with
  // the sender, so every beat of a phase must go to one of its jobs
  task automatic check_leftover(input string name);
    if (model_chan_cursor < chan_beats.size() || model_rx_cursor < rx_beats.size()) begin
      $error("tb_input_buf: phase %s leaves %0d channel and %0d sample beats to no job", name,
             chan_beats.size() - model_chan_cursor, rx_beats.size() - model_rx_cursor);
      errors++;
    end
  endtask

  task automatic do_reset(input int cycles);
    drivers_on = 0;
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    clear_phase();
    rst_n <= 1'b1;
  endtask

  // Channel lead

  // Append both packets of job j and say where they start
  task automatic append_job(input int j, output int chan_start, output int rx_start);
    chan_start = chan_beats.size();
    append_packet(1, jobs[j], jobs[j].chan_mutation, jobs[j].chan_at, j);
    rx_start = rx_beats.size();
    append_packet(0, jobs[j], jobs[j].rx_mutation, jobs[j].rx_at, j);
  endtask

  function automatic int chan_total(input job_s job);
    return job.symbols * job.prbs * prb_beats(job.nr8);
  endfunction

  function automatic int rx_total(input job_s job);
    return job.symbols * job.prbs * GROUPS_PER_PRB * GROUP_RES * re_beats(job.nr8);
  endfunction

  // One sender that sends each PRB's channel beats, then that PRB's samples
  task automatic build_prb_serial();
    int previous_rx;
    previous_rx = -1;
    for (int j = 0; j < jobs.size(); j++) begin
      int chan_start;
      int rx_start;
      append_job(j, chan_start, rx_start);
      for (int p = 0; p < jobs[j].symbols * jobs[j].prbs; p++) begin
        int rx_first;
        int chan_first;
        rx_first = rx_start + p * GROUPS_PER_PRB * GROUP_RES * re_beats(jobs[j].nr8);
        chan_first = chan_start + p * prb_beats(jobs[j].nr8);
        rx_beats[rx_first].need_other = chan_first + prb_beats(jobs[j].nr8) - 1;
        rx_beats[rx_first].need_delay = 1;
        if (chan_first > 0) begin
          chan_beats[chan_first].need_other = (p > 0) ? rx_first - 1 : previous_rx;
          chan_beats[chan_first].need_delay = 1;
        end
      end
      // The start beats wait for the job, the second beats for the previous job's end
      for (int i = chan_start + 2; i < chan_beats.size(); i++) begin
        chan_beats[i].no_stall = 1;
      end
      for (int i = rx_start + 2; i < rx_beats.size(); i++) begin
        rx_beats[i].no_stall = 1;
      end
      previous_rx = rx_beats.size() - 1;
    end
  endtask

  // A channel sender exactly at the lead: each beat is offered as soon as the
  // samples it needs have counted, and must be taken at once. The samples come
  // slowly, so the lead is reached again and again.
  task automatic build_at_lead(input int j);
    int chan_start;
    int rx_start;
    append_job(j, chan_start, rx_start);
    chan_beats[chan_start].after_job = j;
    rx_beats[rx_start].after_job = j;
    for (int n = 1; n <= chan_total(jobs[j]); n++) begin
      int samples;
      samples = samples_for_beat(n);
      if (samples > 0) begin
        chan_beats[chan_start+n-1].need_other = rx_start + samples * re_beats(jobs[j].nr8) - 1;
        chan_beats[chan_start+n-1].need_delay = SAMPLE_LEAD_DELAY;
      end
      chan_beats[chan_start+n-1].no_stall = (n > 1);
    end
    for (int i = 1; i < rx_total(jobs[j]); i++) begin
      rx_beats[rx_start+i].gap = $urandom % 7;
      rx_beats[rx_start+i].no_stall = 1;
    end
  endtask

  // A channel sender that always offers the next beat: up to the lead every
  // beat is taken at once, and every later beat is taken exactly when the
  // samples it needs have counted, or a cycle after the beat before it
  task automatic build_past_lead(input int j);
    int chan_start;
    int rx_start;
    append_job(j, chan_start, rx_start);
    chan_beats[chan_start].after_job = j;
    for (int n = 2; n <= chan_total(jobs[j]); n++) begin
      if (n <= chan_lead_start()) begin
        chan_beats[chan_start+n-1].no_stall = 1;
      end else begin
        chan_beats[chan_start+n-1].take_after =
            rx_start + samples_for_beat(n) * re_beats(jobs[j].nr8) - 1;
        chan_beats[chan_start+n-1].take_delay = SAMPLE_LEAD_DELAY;
      end
    end
    // The samples start well after the channel reached its lead
    rx_beats[rx_start].need_other = chan_start + chan_lead_start() - 1;
    rx_beats[rx_start].need_delay = 200;
    for (int i = 1; i < rx_total(jobs[j]); i++) begin
      rx_beats[rx_start+i].gap = 8;
    end
  endtask

  // Abort with the channel a packet ahead (job A's channel packet taken, job B's
  // start beat parked), then a restart in which the stale packets of A and B
  // arrive late and must be dropped. In variant 1 A's y packet has started and
  // is drained during the flush.
  task automatic abort_lead(input int variant);
    int chan_start[2];
    int rx_start  [2];
    int guard;
    clear_phase();
    chan_valid_percent = 100;
    rx_valid_percent   = 100;
    qr_ready_percent   = 100;
    rot_ready_percent  = 100;
    for (int j = 0; j < 2; j++) begin
      job_s job;
      job = new_job(MUT_NONE, MUT_NONE);
      job.symbols = 1;
      job.prbs = 2 - j;
      jobs.push_back(job);
    end
    for (int j = 0; j < 2; j++) begin
      chan_start[j] = chan_beats.size();
      append_packet(1, jobs[j], MUT_NONE, 0, j);
    end
    for (int j = 0; j < 2; j++) begin
      rx_start[j] = rx_beats.size();
      append_packet(0, jobs[j], MUT_NONE, 0, j);
    end
    // Late y packets: offered once the first job after the restart is accepted
    rx_beats[rx_start[1]].after_job = 1;
    if (variant == 0) begin
      rx_beats[rx_start[0]].after_job = 1;
    end else begin
      rx_beats[rx_start[0]+6].gap = 150;
    end
    model_phase();
    drivers_on = 1;
    guard = 0;
    while (chan_seen < chan_total(
        jobs[0]
    ) + 1 || rx_seen < ((variant == 0) ? 0 : 6)) begin
      @(posedge clk);
      guard++;
      if (guard > 5000) begin
        $fatal(1, "tb_input_buf: abort with lead never reached its start point");
      end
    end
    repeat (5) @(posedge clk);
    if (dut.chan_level == '0) begin
      $error("tb_input_buf: abort with lead found the channel FIFO empty");
      errors++;
    end
    flush_and_restart();
    $display("tb_input_buf: abort with lead %0d passed at cycle %0d", variant, cycle);
  endtask

  // Flush now, queue fresh jobs whose packets follow the old ones, and check
  // that the fresh jobs take only their own packets
  task automatic flush_and_restart();
    int old_jobs;
    int guard;
    jp_flush <= 1'b1;
    flushing = 1;
    @(posedge clk);
    expect_groups.delete();
    expect_rx.delete();
    expect_done.delete();
    old_jobs = jobs.size();
    job_next = 1 << 30;
    for (int j = 0; j < 3; j++) begin
      job_s job;
      job = new_job(MUT_NONE, MUT_NONE);
      job.exact_code = STATUS_OK;
      jobs.push_back(job);
    end
    for (int j = old_jobs; j < jobs.size(); j++) begin
      append_packet(1, jobs[j], MUT_NONE, 0, j);
      append_packet(0, jobs[j], MUT_NONE, 0, j);
    end
    guard = 0;
    repeat (3) @(posedge clk);
    while (!inbuf_idle) begin
      @(posedge clk);
      guard++;
      if (guard > 50000) begin
        $fatal(1, "tb_input_buf: flush never went idle");
      end
    end
    if (dut.chan_level != '0) begin
      $error("tb_input_buf: idle with words in the channel FIFO");
      errors++;
    end
    jp_flush <= 1'b0;
    @(posedge clk);
    flushing = 0;
    model_chan_cursor = 0;
    model_rx_cursor = 0;
    for (int j = old_jobs; j < jobs.size(); j++) begin
      model_job(j);
    end
    jobs_done = old_jobs;
    job_next = old_jobs;
    guard = 0;
    while (jobs_done < jobs.size() || expect_groups.size() != 0 || expect_rx.size() != 0) begin
      @(posedge clk);
      guard++;
      if (guard > PHASE_GUARD) begin
        $fatal(1, "tb_input_buf: jobs after flush stuck");
      end
    end
  endtask

  // Wait for a condition with a cycle limit
  task automatic wait_taken(input bit is_chan, input int count, input string what);
    int guard;
    guard = 0;
    while ((is_chan ? chan_seen : rx_seen) < count) begin
      @(posedge clk);
      guard++;
      if (guard > PHASE_GUARD) begin
        $fatal(1, "tb_input_buf: %s never happened", what);
      end
    end
  endtask

  task automatic wait_all_sent(input string what);
    int guard;
    guard = 0;
    while (chan_sent < chan_beats.size() || rx_sent < rx_beats.size()) begin
      @(posedge clk);
      guard++;
      if (guard > PHASE_GUARD) begin
        $fatal(1, "tb_input_buf: %s: beats left with the sender", what);
      end
    end
  endtask

  // Release after a failed status write. Job A runs and the start beat of the
  // next job's packet is held behind it on the chosen streams (bit 1 channel,
  // bit 0 samples). Variant 0 opens the drop window: the held beats go, the
  // rest of the packets and more packets are taken and dropped. Variant 1 is
  // a restart written before the table emptied: the held beats go and nothing
  // is taken. Variant 2 resets in the middle of the drop. After the release
  // the jobs from A on are sent again and must end OK.
  task automatic release_phase(input int variant, input bit [1:0] streams);
    job_s job;
    job_s next;
    beat_s packet[$];
    int old_jobs;
    int guard;
    string name;
    name = $sformatf("release %0d streams %b", variant, streams);
    clear_phase();
    chan_valid_percent = 100;
    rx_valid_percent = 100;
    qr_ready_percent = 100;
    rot_ready_percent = 100;
    job = new_job(MUT_NONE, MUT_NONE);
    job.symbols = 1;
    job.prbs = 2;
    job.exact_code = STATUS_OK;
    jobs.push_back(job);
    next = new_job(MUT_NONE, MUT_NONE);
    append_packet(1, job, MUT_NONE, 0, 0);
    append_packet(0, job, MUT_NONE, 0, 0);
    if (streams[1]) begin
      build_chan(next, next.seq, packet);
      foreach (packet[i]) chan_beats.push_back(packet[i]);
    end
    if (streams[0]) begin
      build_rx(next, next.seq, packet);
      foreach (packet[i]) rx_beats.push_back(packet[i]);
    end
    model_phase();
    drivers_on = 1;
    wait_taken(1, chan_total(job) + int'(streams[1]), {name, ": channel start beat held"});
    wait_taken(0, rx_total(job) + int'(streams[0]), {name, ": sample start beat held"});
    guard = 0;
    while (jobs_done < 1 || expect_groups.size() != 0 || expect_rx.size() != 0) begin
      @(posedge clk);
      guard++;
      if (guard > PHASE_GUARD) begin
        $fatal(1, "tb_input_buf: %s: job A stuck", name);
      end
    end
    repeat (4) @(posedge clk);
    if (dut.u_chan.u_seq.hold_valid_q !== streams[1] || dut.u_rx.u_seq.hold_valid_q !== streams[0]) begin
      $error("tb_input_buf: %s: held beats %b%b before the release", name,
             dut.u_chan.u_seq.hold_valid_q, dut.u_rx.u_seq.hold_valid_q);
      errors++;
    end

    drop_stalls = 0;
    if (variant == 1) begin
      jp_inbuf_discard <= 1'b1;
      @(posedge clk);
      jp_inbuf_discard <= 1'b0;
      repeat (20) @(posedge clk);
      if ((streams[1] && chan_seen != chan_total(
              job
          ) + 1) || (streams[0] && rx_seen != rx_total(
              job
          ) + 1)) begin
        $error("tb_input_buf: %s: beats taken on a discard without a drop", name);
        errors++;
      end
    end else begin
      // Packets of every kind during the drop, none of them counted
      build_extra_packet(1, job.seq - 1'b1, packet, 40);
      foreach (packet[i]) chan_beats.push_back(packet[i]);
      build_extra_packet(0, job.seq, packet, 30);
      foreach (packet[i]) rx_beats.push_back(packet[i]);
      append_beat(1, make_beat(random_data(), 1'b1, '0));
      append_beat(0, make_beat(random_data(), 1'b0, '0));
      jp_inbuf_discard <= 1'b1;
      jp_inbuf_drop    <= 1'b1;
      if (variant == 2) begin
        repeat (5 + $urandom % 20) @(posedge clk);
        drivers_on = 0;
        rst_n <= 1'b0;
        jp_inbuf_discard <= 1'b0;
        jp_inbuf_drop    <= 1'b0;
        repeat (2) @(posedge clk);
        clear_phase();
        rst_n <= 1'b1;
        @(posedge clk);
        if (dut.u_chan.u_seq.hold_valid_q || dut.u_rx.u_seq.hold_valid_q || s_axis_chan_tready ||
            s_axis_rx_tready) begin
          $error("tb_input_buf: %s: input taken after the reset without a job", name);
          errors++;
        end
        $display("tb_input_buf: phase %s passed at cycle %0d", name, cycle);
        return;
      end
      wait_all_sent(name);
      repeat (3) @(posedge clk);
      jp_inbuf_drop <= 1'b0;
      @(posedge clk);
      jp_inbuf_discard <= 1'b0;
      @(posedge clk);
      if (drop_stalls != 0) begin
        $error("tb_input_buf: %s: READY low in %0d cycles of the drop", name, drop_stalls);
        errors++;
      end
      if (dut.u_chan.u_seq.hold_valid_q || dut.u_rx.u_seq.hold_valid_q) begin
        $error("tb_input_buf: %s: a beat is held after the drop", name);
        errors++;
      end
    end
    if (jobs_done != 1 || stale_seen[1] != 0 || stale_seen[0] != 0) begin
      $error("tb_input_buf: %s: %0d jobs done and %0d stale packets before the re-run", name,
             jobs_done, stale_seen[1] + stale_seen[0]);
      errors++;
    end

    // The jobs from A on are sent again. What the sender still holds of the
    // next packet arrives without its start beat and is dropped.
    old_jobs = jobs.size();
    model_chan_cursor = chan_seen;
    model_rx_cursor = rx_seen;
    seq_now = job.seq;
    for (int j = 0; j < 3; j++) begin
      job_s again;
      again = new_job(MUT_NONE, MUT_NONE);
      again.symbols = 1;
      again.prbs = 2;
      again.exact_code = STATUS_OK;
      jobs.push_back(again);
      append_packet(1, again, MUT_NONE, 0, old_jobs + j);
      append_packet(0, again, MUT_NONE, 0, old_jobs + j);
    end
    for (int j = old_jobs; j < jobs.size(); j++) begin
      model_job(j);
    end
    guard = 0;
    while (jobs_done < jobs.size() || expect_groups.size() != 0 || expect_rx.size() != 0) begin
      @(posedge clk);
      guard++;
      if (guard > PHASE_GUARD) begin
        $fatal(1, "tb_input_buf: %s: re-run jobs stuck", name);
      end
    end
    repeat (5) @(posedge clk);
    check_stale(name);
    $display("tb_input_buf: phase %s passed at cycle %0d", name, cycle);
  endtask


  // Sequence window

  // The interface chapter's rule at packet level, apart from the beat-level
  // model: jobs judge start numbers in ring order, d = 0 takes the packet, d
  // from 1 to W ends the job as FRAMING_ERROR and keeps the packet, and any
  // other d drops it as stale. A packet offered only after job v is accepted
  // is not there for the jobs before v, and a job that finds no packet times out.
  typedef struct {
    logic [SEQ_W-1:0] number;
    int visible_from;
  } packet_ref_s;

  task automatic packet_rule(input packet_ref_s packets[$], input logic [SEQ_W-1:0] first_seq,
                             input int count, output int codes[$], output int stale);
    int cursor;
    cursor = 0;
    stale  = 0;
    codes.delete();
    for (int j = 0; j < count; j++) begin
      logic [SEQ_W-1:0] seq;
      int code;
      seq  = first_seq + SEQ_W'(j);
      code = STATUS_INPUT_TIMEOUT;
      while (cursor < packets.size() && packets[cursor].visible_from <= j) begin
        logic [SEQ_W-1:0] d;
        d = packets[cursor].number - seq;
        if (d == '0) begin
          code = STATUS_OK;
          cursor++;
          break;
        end
        if (d <= SEQ_W'(SEQ_WINDOW)) begin
          code = STATUS_FRAMING_ERROR;
          break;
        end
        stale++;
        cursor++;
      end
      codes.push_back(code);
    end
  endtask

  // A whole packet numbered number, shaped like job's
  task automatic append_copy(input bit is_chan, input job_s job, input logic [SEQ_W-1:0] number,
                             input int after_job);
    beat_s packet[$];
    if (is_chan) begin
      build_chan(job, number, packet);
    end else begin
      build_rx(job, number, packet);
    end
    packet[0].after_job = after_job;
    foreach (packet[i]) append_beat(is_chan, packet[i]);
  endtask

  function automatic string stream_name(input bit is_chan);
    return is_chan ? "channel" : "sample";
  endfunction

  // Give the jobs the codes of the packet-level rule, play the phase and
  // check the stream's stale count exactly
  task automatic play_ruled(input string name, input bit is_chan, input packet_ref_s refs[$]);
    int codes [$];
    int stale;
    packet_rule(refs, jobs[0].seq, jobs.size(), codes, stale);
    foreach (codes[j]) jobs[j].exact_code = codes[j];
    play_phase(name);
    if (stale_seen[is_chan] != stale) begin
      $error("tb_input_buf: phase %s counted %0d %s stale packets, the rule gives %0d", name,
             stale_seen[is_chan], stream_name(is_chan), stale);
      errors++;
    end
  endtask

  // One stream carries an extra packet numbered number, before job 0's own
  // packet or right after it, and every job's packets otherwise
  task automatic window_phase(input bit is_chan, input logic [SEQ_W-1:0] ahead, input bit after);
    packet_ref_s refs[$];
    string name;
    clear_phase();
    for (int j = 0; j < SEQ_WINDOW + 3; j++) begin
      job_s job;
      job = new_job(MUT_NONE, MUT_NONE);
      job.symbols = 1;
      job.prbs = 2;
      jobs.push_back(job);
    end
    for (int j = 0; j < jobs.size(); j++) begin
      if (j == 0 && !after) begin
        append_copy(is_chan, jobs[0], jobs[0].seq + ahead, -1);
        refs.push_back('{jobs[0].seq + ahead, 0});
      end
      append_packet(is_chan, jobs[j], MUT_NONE, 0, j);
      refs.push_back('{jobs[j].seq, 0});
      if (j == 0 && after) begin
        append_copy(is_chan, jobs[0], jobs[0].seq + ahead, -1);
        refs.push_back('{jobs[0].seq + ahead, 0});
      end
      append_packet(!is_chan, jobs[j], MUT_NONE, 0, j);
    end
    name = $sformatf(
        "window %s d %0d %s",
        stream_name(
            is_chan
        ),
        ahead,
        after ? "after its own" : "before its own"
    );
    play_ruled(name, is_chan, refs);
  endtask

  // Job 0's packet on one stream loses its TLAST after 5 beats and a whole
  // packet numbered SEQ + d cuts it. Job 0 ends as LENGTH_ERROR and judges the
  // cutting beat itself, so d = W + 1 is stale at once.
  task automatic cut_phase(input bit is_chan, input logic [SEQ_W-1:0] ahead);
    int start;
    clear_phase();
    for (int j = 0; j < SEQ_WINDOW + 3; j++) begin
      job_s job;
      job = new_job(MUT_NONE, MUT_NONE);
      job.symbols = 1;
      job.prbs = 2;
      jobs.push_back(job);
    end
    jobs[0].exact_code = STATUS_LENGTH_ERROR;
    for (int j = 0; j < jobs.size(); j++) begin
      start = stream_size(is_chan);
      append_packet(is_chan, jobs[j], MUT_NONE, 0, j);
      if (j == 0) begin
        while (stream_size(
            is_chan
        ) > start + 5) begin
          if (is_chan) void'(chan_beats.pop_back());
          else void'(rx_beats.pop_back());
        end
        append_copy(is_chan, jobs[0], jobs[0].seq + ahead, -1);
      end
      append_packet(!is_chan, jobs[j], MUT_NONE, 0, j);
    end
    play_phase($sformatf("cut %s d %0d", stream_name(is_chan), ahead));
    if (stale_seen[is_chan] != stale_expected[is_chan]) begin
      $error("tb_input_buf: cut %s d %0d counted %0d stale packets, the model gives %0d",
             stream_name(is_chan), ahead, stale_seen[is_chan], stale_expected[is_chan]);
      errors++;
    end
  endtask

  // Channel framing corners: a stale packet of one beat, a start beat without
  // its header bit that is also the packet's last, a misframed last beat, and
  // a misframed packet without TLAST that the next packet's start bit cuts
  task automatic chan_corner_phase();
    beat_s packet[$];
    int start;
    clear_phase();
    for (int j = 0; j < 5; j++) begin
      job_s job;
      job = new_job(MUT_NONE, MUT_NONE);
      job.symbols = 1;
      job.prbs = 2;
      job.exact_code = (j == 0 || j == 4) ? STATUS_OK : STATUS_LENGTH_ERROR;
      jobs.push_back(job);
    end
    build_extra_packet(1, jobs[0].seq - 16'd3, packet, 1);
    foreach (packet[i]) chan_beats.push_back(packet[i]);
    for (int j = 0; j < jobs.size(); j++) begin
      start = chan_beats.size();
      append_packet(1, jobs[j], MUT_NONE, 0, j);
      case (j)
        1: begin
          while (chan_beats.size() > start + 1) void'(chan_beats.pop_back());
          chan_beats[start].user[1] = 1'b0;
          chan_beats[start].last = 1'b1;
        end
        2: begin
          while (chan_beats.size() > start + 6) void'(chan_beats.pop_back());
          chan_beats[start+5].user[1] = 1'b1;
          chan_beats[start+5].last = 1'b1;
        end
        3: begin
          while (chan_beats.size() > start + 9) void'(chan_beats.pop_back());
          chan_beats[start+5].user[1] = 1'b1;
        end
        default: ;
      endcase
      append_packet(0, jobs[j], MUT_NONE, 0, j);
    end
    play_phase("channel framing corners");
    if (stale_seen[1] != 1) begin
      $error("tb_input_buf: channel framing corners counted %0d stale packets, expected 1",
             stale_seen[1]);
      errors++;
    end
  endtask

  // The sample packets of jobs 0 to lost - 1 are lost and the sender sends
  // on. Past the window, job 0 times out on the packets sent so far, and the
  // sender then recovers as the interface chapter says with job W's packet.
  task automatic lost_phase(input int lost);
    packet_ref_s refs[$];
    int count;
    clear_phase();
    count = lost + 3;
    if (lost > SEQ_WINDOW) begin
      count = SEQ_WINDOW + 4;
    end
    for (int j = 0; j < count; j++) begin
      job_s job;
      job = new_job(MUT_NONE, MUT_NONE);
      job.symbols = 1;
      job.prbs = 2 + j % 3;
      jobs.push_back(job);
      append_packet(1, job, MUT_NONE, 0, j);
    end
    if (lost <= SEQ_WINDOW) begin
      for (int j = lost; j < count; j++) begin
        append_packet(0, jobs[j], MUT_NONE, 0, j);
        refs.push_back('{jobs[j].seq, 0});
      end
    end else begin
      for (int j = lost; j < count; j++) begin
        append_packet(0, jobs[j], MUT_NONE, 0, j);
        refs.push_back('{jobs[j].seq, 0});
      end
      for (int j = SEQ_WINDOW; j < count; j++) begin
        append_copy(0, jobs[j], jobs[j].seq, (j == SEQ_WINDOW) ? 1 : -1);
        refs.push_back('{jobs[j].seq, 1});
      end
    end
    play_ruled($sformatf("%0d lost in a row", lost), 0, refs);
  endtask

  // Random mutation mix
  function automatic int pick_mutation();
    int roll;
    roll = $urandom % 100;
    if (roll < 55) begin
      return MUT_NONE;
    end
    return 1 + $urandom % (MUT_JUNK_BEFORE);
  endfunction

  // Eight receive antennas

  // A job whose packet on one stream is cut between the two beats of an RE:
  // kind 0 by TLAST on a first beat, 1 by a start bit on a second beat, 2 by a
  // time-out before a second beat. Every RE before the cut is whole and the
  // next job is exact.
  task automatic half_cut_phase(input int kind);
    job_s job;
    clear_phase();
    timeout_value = 300;
    regs_inbuf_timeout = TIMEOUT_W'(timeout_value);
    for (int j = 0; j < 6; j++) begin
      job = new_job(
          MUT_NONE,
          (j % 2 == 1) ? MUT_NONE :
                    (kind == 0) ? MUT_SHORT : (kind == 1) ? MUT_START_INSIDE : MUT_GAP
      );
      job.symbols = 1;
      job.prbs = 1 + $urandom % 3;
      // Even offsets put the cut on an RE's first beat or before its second
      job.rx_at = 2 * ($urandom % 11);
      job.gap = timeout_value + 200;
      job.exact_code = (j % 2 == 1) ? STATUS_OK :
          (kind == 2) ? STATUS_INPUT_TIMEOUT : STATUS_LENGTH_ERROR;
      jobs.push_back(job);
    end
    run_phase($sformatf("cut between an RE's beats, kind %0d", kind));
    timeout_value = 2000;
    regs_inbuf_timeout = TIMEOUT_W'(timeout_value);
  endtask

  // An abort (variant 0) or a reset (variant 1) while the intake holds the
  // first beat of an RE, then fresh jobs that must be exact
  task automatic half_stop_phase(input int variant);
    int guard;
    int old_jobs;
    string name;
    name = (variant == 0) ? "abort between an RE's beats" : "reset between an RE's beats";
    clear_phase();
    chan_valid_percent = 100;
    rx_valid_percent   = 100;
    qr_ready_percent   = 100;
    rot_ready_percent  = 100;
    for (int j = 0; j < 2; j++) begin
      job_s job;
      job = new_job(MUT_NONE, MUT_NONE);
      job.symbols = 1;
      job.prbs = 4;
      jobs.push_back(job);
    end
    build_phase();
    // The sender pauses before the second beat of RE 4
    rx_beats[9].gap = 300;
    model_phase();
    drivers_on = 1;
    guard = 0;
    while (rx_seen < 9) begin
      @(posedge clk);
      guard++;
      if (guard > 5000) begin
        $fatal(1, "tb_input_buf: %s never reached RE 4", name);
      end
    end
    repeat (20) @(posedge clk);
    if (dut.u_rx.second_q !== 1'b1 || rx_seen != 9) begin
      $error("tb_input_buf: %s: no half RE held before the stop", name);
      errors++;
    end
    if (variant == 1) begin
      do_reset(2);
      if (dut.u_rx.second_q !== 1'b0) begin
        $error("tb_input_buf: %s: half RE kept through the reset", name);
        errors++;
      end
      for (int j = 0; j < 3; j++) begin
        job_s job;
        job = new_job(MUT_NONE, MUT_NONE);
        job.exact_code = STATUS_OK;
        jobs.push_back(job);
      end
      run_phase(name);
      return;
    end
    jp_flush <= 1'b1;
    flushing = 1;
    @(posedge clk);
    expect_groups.delete();
    expect_rx.delete();
    expect_done.delete();
    old_jobs = jobs.size();
    job_next = 1 << 30;
    for (int j = 0; j < 3; j++) begin
      job_s job;
      job = new_job(MUT_NONE, MUT_NONE);
      job.exact_code = STATUS_OK;
      jobs.push_back(job);
    end
    for (int j = old_jobs; j < jobs.size(); j++) begin
      append_packet(1, jobs[j], MUT_NONE, 0, j);
      append_packet(0, jobs[j], MUT_NONE, 0, j);
    end
    guard = 0;
    repeat (3) @(posedge clk);
    while (!inbuf_idle) begin
      @(posedge clk);
      guard++;
      if (guard > 50000) begin
        $fatal(1, "tb_input_buf: flush never went idle");
      end
    end
    if (dut.u_rx.second_q !== 1'b0) begin
      $error("tb_input_buf: %s: half RE kept through the abort", name);
      errors++;
    end
    jp_flush <= 1'b0;
    @(posedge clk);
    flushing = 0;
    model_chan_cursor = 0;
    model_rx_cursor = 0;
    for (int j = old_jobs; j < jobs.size(); j++) begin
      model_job(j);
    end
    check_leftover(name);
    jobs_done = old_jobs;
    job_next = old_jobs;
    guard = 0;
    while (jobs_done < jobs.size() || expect_groups.size() != 0 || expect_rx.size() != 0) begin
      @(posedge clk);
      guard++;
      if (guard > PHASE_GUARD) begin
        $fatal(1, "tb_input_buf: jobs after the abort stuck");
      end
    end
    $display("tb_input_buf: phase %s passed at cycle %0d", name, cycle);
  endtask

  // Jobs whose sender uses the other NR on the channel stream (bit 1), the
  // sample stream (bit 0) or both, in both directions, each followed by a
  // clean job. The other stream leads by a random amount, so the mismatch is
  // found before, while or after that stream's packet has started.
  task automatic mismatch_phase(input bit with_errors);
    clear_phase();
    chan_valid_percent = with_errors ? 70 : 100;
    rx_valid_percent   = with_errors ? 70 : 100;
    qr_ready_percent   = with_errors ? 50 : 100;
    rot_ready_percent  = with_errors ? 50 : 100;
    for (int round = 0; round < 2; round++) begin
      for (int nr8 = 0; nr8 < 2; nr8++) begin
        for (int streams = 1; streams < 4; streams++) begin
          job_s job;
          job = new_job(MUT_NONE, MUT_NONE);
          job.nr8 = nr8;
          job.chan_nr8 = job.nr8 ^ streams[1];
          job.rx_nr8 = job.nr8 ^ streams[0];
          job.lead = $urandom % 60;
          job.lead_chan = $urandom % 2;
          if (!with_errors) begin
            job.exact_code = STATUS_NR_MISMATCH;
          end else if ($urandom % 2 == 0) begin
            // A short packet on the matched stream, which the mismatch may beat
            if (streams == 1) job.chan_mutation = MUT_SHORT;
            if (streams == 2) job.rx_mutation = MUT_SHORT;
          end
          job.reject = with_errors && ($urandom % 4 == 0);
          jobs.push_back(job);
          job = new_job(MUT_NONE, MUT_NONE);
          job.exact_code = with_errors ? -1 : STATUS_OK;
          jobs.push_back(job);
        end
      end
    end
    run_phase(with_errors ? "NR mismatches with other errors" : "NR mismatches");
  endtask

  // The chapter's example: job A at NR = 4 with one symbol of two PRBs gets
  // both packets at NR = 8. The channel start beat ends it, its sample packet
  // comes later and is stale for job B, and the allowances grow by the beats
  // still missing at the lengths of NR = 8, 50 channel and 48 sample beats.
  task automatic mismatch_example(input bit chan_first);
    int chan_start;
    int rx_start;
    clear_phase();
    chan_valid_percent = 100;
    rx_valid_percent   = 100;
    qr_ready_percent   = 100;
    rot_ready_percent  = 100;
    for (int j = 0; j < 2; j++) begin
      job_s job;
      job = new_job(MUT_NONE, MUT_NONE);
      job.nr8 = 0;
      job.chan_nr8 = (j == 0);
      job.rx_nr8 = (j == 0);
      job.symbols = 1;
      job.prbs = 2 - j;
      job.exact_code = (j == 0) ? STATUS_NR_MISMATCH : STATUS_OK;
      jobs.push_back(job);
    end
    append_job(0, chan_start, rx_start);
    if (chan_first) begin
      rx_beats[rx_start].after_job = 1;
    end else begin
      chan_beats[chan_start].after_job = 1;
    end
    append_job(1, chan_start, rx_start);
    allowance_expect_chan[0] = chan_first ? 50 - 1 : 50;
    allowance_expect_rx[0]   = chan_first ? 48 : 48 - 1;
    play_phase($sformatf("NR mismatch example, %s first", chan_first ? "channel" : "samples"));
    if (stale_seen[1] != int'(!chan_first) || stale_seen[0] != int'(chan_first) ||
        allowance_checks < 2) begin
      $error("tb_input_buf: mismatch example counted %0d and %0d stale, %0d allowances checked",
             stale_seen[1], stale_seen[0], allowance_checks);
      errors++;
    end
  endtask

  // Job 0 loses its packet on one stream, and job 1's packet on it, held by
  // job 0, was sent at the other NR: job 0 ends as FRAMING_ERROR and job 1,
  // which checks the held beat, as NR_MISMATCH. Job 2 is clean.
  task automatic held_mismatch_phase(input bit is_chan);
    clear_phase();
    for (int j = 0; j < 3; j++) begin
      job_s job;
      job = new_job((is_chan && j == 0) ? MUT_LOST : MUT_NONE,
                    (!is_chan && j == 0) ? MUT_LOST : MUT_NONE);
      job.nr8 = $urandom % 2;
      job.chan_nr8 = job.nr8 ^ (is_chan && j == 1);
      job.rx_nr8 = job.nr8 ^ (!is_chan && j == 1);
      job.symbols = 1;
      job.prbs = 2;
      job.exact_code = (j == 0) ? STATUS_FRAMING_ERROR : (j == 1) ? STATUS_NR_MISMATCH : STATUS_OK;
      jobs.push_back(job);
    end
    run_phase($sformatf("held %s beat at the other NR", stream_name(is_chan)));
  endtask

  // Drain allowance with a time-out between an RE's two beats: the discarded
  // first beat counts as taken. A job of 14 symbols of 273 PRBs checks the
  // 17-bit counts (91,728 sample beats), and a rejected job drains at NR = 8
  // as codes 2 and 3 do.
  task automatic nr8_tail_phase(input int symbols, input int prbs, input int taken,
                                input bit reject);
    job_s job;
    clear_phase();
    timeout_value = 300;
    regs_inbuf_timeout = TIMEOUT_W'(timeout_value);
    job = new_job(MUT_NONE, MUT_GAP);
    job.nr8 = 1;
    job.chan_nr8 = 1;
    job.rx_nr8 = 1;
    job.reject = reject;
    job.symbols = symbols;
    job.prbs = prbs;
    job.rx_at = taken - 1;
    job.gap = timeout_value + 100;
    job.exact_code = STATUS_INPUT_TIMEOUT;
    jobs.push_back(job);
    job = new_job(MUT_NONE, MUT_NONE);
    job.symbols = 1;
    job.prbs = 2;
    job.exact_code = STATUS_OK;
    jobs.push_back(job);
    build_phase();
    allowance_expect_rx[0] = rx_total(jobs[0]) - taken;
    fork
      play_phase($sformatf(
                 "late tail at NR 8, %0d x %0d%s", symbols, prbs, reject ? " rejected" : ""));
      begin
        while (dut.timeout_expire !== 1'b1) @(posedge clk);
        allowance_expect_chan[0] = chan_total(jobs[0]) - chan_seen;
      end
    join
    if (allowance_checks < 2) begin
      $error("tb_input_buf: late tail at NR 8 checked %0d allowances", allowance_checks);
      errors++;
    end
    timeout_value = 2000;
    regs_inbuf_timeout = TIMEOUT_W'(timeout_value);
  endtask

  task automatic nr8_suite();
    do_reset(3);

    // Jobs of both NR mixed, clean and with every error kind
    nr8_percent = 50;
    timeout_value = 4000;
    regs_inbuf_timeout = TIMEOUT_W'(timeout_value);
    for (int round = 0; round < 3; round++) begin
      clear_phase();
      chan_valid_percent = 30 + $urandom % 71;
      rx_valid_percent   = 30 + $urandom % 71;
      qr_ready_percent   = 20 + $urandom % 81;
      rot_ready_percent  = 20 + $urandom % 81;
      for (int j = 0; j < 30; j++) begin
        job_s job;
        job = new_job((round == 0) ? MUT_NONE : pick_mutation(),
                      (round == 0) ? MUT_NONE : pick_mutation());
        job.reject = (round > 0) && ($urandom % 6 == 0);
        job.lead = ($urandom % 3 == 0) ? $urandom % 100 : 0;
        if (job.chan_mutation == MUT_LOST || job.rx_mutation == MUT_LOST) begin
          job.stale_age = 1 + $urandom % 32768;
        end
        jobs.push_back(job);
      end
      jobs.push_back(new_job(MUT_NONE, MUT_NONE));
      run_phase("both NR mixed");
    end

    // NR mismatches on each stream and on both
    mismatch_phase(0);
    mismatch_phase(1);
    nr8_percent = 0;
    for (int first = 0; first < 2; first++) begin
      mismatch_example(first == 1);
    end
    nr8_percent = 50;
    held_mismatch_phase(1);
    held_mismatch_phase(0);

    // Cuts between the two beats of an RE
    nr8_percent = 0;
    phase_nr8   = 1;
    for (int kind = 0; kind < 3; kind++) begin
      half_cut_phase(kind);
    end
    half_stop_phase(0);
    half_stop_phase(1);
    nr8_tail_phase(2, 20, 39, 0);
    nr8_tail_phase(2, 273, 1000, 1);

    // The largest job at NR = 8, whole, and cut by a time-out with an
    // allowance past 16 bits
    clear_phase();
    begin
      job_s job;
      job = new_job(MUT_NONE, MUT_NONE);
      job.symbols = SYMBOLS_PER_SLOT;
      job.prbs = MAX_PRBS;
      job.exact_code = STATUS_OK;
      jobs.push_back(job);
      job = new_job(MUT_NONE, MUT_NONE);
      job.exact_code = STATUS_OK;
      jobs.push_back(job);
    end
    chan_valid_percent = 100;
    rx_valid_percent   = 100;
    qr_ready_percent   = 100;
    rot_ready_percent  = 100;
    run_phase("largest job at NR 8");
    nr8_tail_phase(SYMBOLS_PER_SLOT, MAX_PRBS, 1001, 0);
    phase_nr8 = 0;
  endtask

  // Every phase of the suite, at the NR that phase_nr8 gives
  task automatic run_suite();
    do_reset(3);
    // Stale packets twice as long at NR = 8 must not time out the job that drops them
    timeout_value = phase_nr8 ? 4000 : 2000;
    regs_inbuf_timeout = TIMEOUT_W'(timeout_value);
    // Clean jobs at full rate, either stream leading, a beat in the first cycle
    clear_phase();
    for (int j = 0; j < 12; j++) begin
      job_s job;
      job = new_job(MUT_NONE, MUT_NONE);
      job.lead = (j % 3 == 0) ? 0 : 1 + $urandom % 150;
      jobs.push_back(job);
    end
    run_phase("clean");

    // Every error kind, with backpressure everywhere
    chan_valid_percent = 70;
    rx_valid_percent   = 70;
    qr_ready_percent   = 40;
    rot_ready_percent  = 50;
    for (int round = 0; round < 3; round++) begin
      clear_phase();
      for (int mutation = 1; mutation <= MUT_JUNK_BEFORE; mutation++) begin
        jobs.push_back(new_job(mutation, MUT_NONE));
        jobs.push_back(new_job(MUT_NONE, MUT_NONE));
        jobs.push_back(new_job(MUT_NONE, mutation));
        jobs.push_back(new_job(MUT_NONE, MUT_NONE));
      end
      jobs.push_back(new_job(MUT_NONE, MUT_NONE));
      run_phase("errors");
    end

    // Random mix with rejected jobs and sequence jumps
    for (int round = 0; round < 3; round++) begin
      clear_phase();
      chan_valid_percent = 30 + $urandom % 71;
      rx_valid_percent   = 30 + $urandom % 71;
      qr_ready_percent   = 20 + $urandom % 81;
      rot_ready_percent  = 20 + $urandom % 81;
      for (int j = 0; j < 30; j++) begin
        job_s job;
        job = new_job(pick_mutation(), pick_mutation());
        job.reject = ($urandom % 6 == 0);
        job.lead = ($urandom % 3 == 0) ? $urandom % 100 : 0;
        // A lost packet ends its job at a time that depends on the other
        // stream, so there the model cannot tell which job judges a packet
        // two ahead, and a jump would time out every later job. A packet
        // without TLAST is cut by the next job's start beat, which after a
        // jump is stale and lost. The next job then drops the later packets
        // until it times out, at a beat the model cannot place, so no jump
        // follows such a packet either.
        if (job.chan_mutation == MUT_LOST || job.rx_mutation == MUT_LOST) begin
          job.stale_age = 1 + $urandom % 32768;
        end else if ($urandom % 5 == 0 && job.chan_mutation != MUT_NO_TLAST &&
                     job.rx_mutation != MUT_NO_TLAST) begin
          seq_now = seq_now + SEQ_W'($urandom % 1000);
        end
        jobs.push_back(job);
      end
      jobs.push_back(new_job(MUT_NONE, MUT_NONE));
      run_phase("random");
    end

    // Stale packets of every age on each stream, with the other stream
    // leading. With SEQ = 40000 the packets are numbered 39999, 39998, 7233,
    // 7232 and 40002, and none of them may hold up a later job.
    chan_valid_percent = 100;
    rx_valid_percent   = 100;
    qr_ready_percent   = 100;
    rot_ready_percent  = 100;
    clear_phase();
    seq_now = 16'd40000;
    foreach (stale_ages[a]) begin
      for (int stream = 0; stream < 2; stream++) begin
        job_s job;
        job = new_job((stream == 1) ? MUT_STALE_BEFORE : MUT_NONE,
                      (stream == 0) ? MUT_STALE_BEFORE : MUT_NONE);
        job.stale_age = stale_ages[a];
        job.lead = 40 + $urandom % 80;
        job.lead_chan = (stream == 0);
        job.exact_code = STATUS_OK;
        jobs.push_back(job);
      end
    end
    for (int j = 0; j < 4; j++) begin
      job_s job;
      job = new_job(MUT_NONE, MUT_NONE);
      job.exact_code = STATUS_OK;
      jobs.push_back(job);
    end
    run_phase("stale ages");
    if (stale_seen[1] != $size(stale_ages) || stale_seen[0] != $size(stale_ages)) begin
      $error("tb_input_buf: %0d channel and %0d sample stale packets counted, expected %0d each",
             stale_seen[1], stale_seen[0], $size(stale_ages));
      errors++;
    end

    // The next job's packet (SEQ + 1) on either stream while the other stream
    // sits at its lead: the job ends as FRAMING_ERROR and the next job takes
    // the held packet
    clear_phase();
    for (int stream = 0; stream < 2; stream++) begin
      job_s job;
      job = new_job((stream == 1) ? MUT_LOST : MUT_NONE, (stream == 0) ? MUT_LOST : MUT_NONE);
      job.symbols = 2;
      job.prbs = 8;
      job.exact_code = STATUS_FRAMING_ERROR;
      jobs.push_back(job);
      job = new_job(MUT_NONE, MUT_NONE);
      job.lead = 300;
      job.lead_chan = (stream == 0);
      job.exact_code = STATUS_OK;
      jobs.push_back(job);
    end
    jobs.push_back(new_job(MUT_NONE, MUT_NONE));
    run_phase("next job's packet");
    if (stale_seen[1] != 0 || stale_seen[0] != 0) begin
      $error("tb_input_buf: the next job's packet was counted as stale");
      errors++;
    end


    // Every d from 0 to W + 1 and the stale ages 1, 32,767 and 2^16 - W
    // (d = W), on each stream, ahead of the job's own packet and after it
    chan_valid_percent = 100;
    rx_valid_percent   = 100;
    qr_ready_percent   = 100;
    rot_ready_percent  = 100;
    for (int stream = 0; stream < 2; stream++) begin
      for (int after = 0; after < 2; after++) begin
        for (int d = 0; d <= SEQ_WINDOW + 1; d++) begin
          window_phase(stream == 1, SEQ_W'(d), after == 1);
        end
        window_phase(stream == 1, -SEQ_W'(1), after == 1);
        window_phase(stream == 1, -SEQ_W'(32767), after == 1);
        window_phase(stream == 1, -SEQ_W'(65536 - SEQ_WINDOW), after == 1);
      end
    end

    // Packets cut by a start bit with d = 0, 1, W and W + 1
    for (int stream = 0; stream < 2; stream++) begin
      foreach (cut_ahead[c]) begin
        cut_phase(stream == 1, SEQ_W'(cut_ahead[c]));
      end
    end

    chan_corner_phase();

    // Lost sample packets in a row with the sender sending on
    foreach (lost_runs[r]) begin
      lost_phase(lost_runs[r]);
    end
    $display("tb_input_buf: input ended at most %0d cycles after %0d framing errors and time-outs",
             bound_stop_max, bound_events);
    $display("tb_input_buf: done reported at most %0d cycles after them", bound_done_max);

    // Drain allowance: job 0's samples pause after 40 beats and it times out,
    // and job 1 drops the 440 late beats within the allowance, more than
    // INPUT_TIMEOUT of them, and takes its own packet
    timeout_value = 300;
    regs_inbuf_timeout = TIMEOUT_W'(timeout_value);
    clear_phase();
    begin
      job_s job;
      int   chan_start;
      int   rx_start;
      job = new_job(MUT_NONE, MUT_GAP);
      job.symbols = 2;
      job.prbs = 20;
      job.rx_at = 39;
      job.gap = timeout_value + 100;
      job.exact_code = STATUS_INPUT_TIMEOUT;
      jobs.push_back(job);
      job = new_job(MUT_NONE, MUT_NONE);
      job.symbols = 1;
      job.prbs = 2;
      job.exact_code = STATUS_OK;
      jobs.push_back(job);
      build_phase();
      // The model drops the late beats, and the allowance check runs when
      // job 0 ends, with the channel beats it took counted at the ports
      allowance_expect_rx[0] = rx_total(jobs[0]) - 40;
      fork
        play_phase("late tail");
        begin
          while (dut.timeout_expire !== 1'b1) @(posedge clk);
          allowance_expect_chan[0] = chan_total(jobs[0]) - chan_seen;
        end
      join
      if (allowance_checks < 2) begin
        $error("tb_input_buf: late tail checked %0d allowances", allowance_checks);
        errors++;
      end
    end


    // A d = 0 start clears the allowance. Job 0's samples stop after 20
    // beats without TLAST and it times out, leaving 460 in the allowance.
    // Job 1 takes its own packet, which clears it, so job 2 counts the 400
    // beats of a stale packet ahead of its own and times out. The stale beat
    // at 300 is marked for the model only, as the beat near which job 2 ends.
    clear_phase();
    begin
      job_s job;
      int chan_start;
      int rx_start;
      beat_s packet[$];
      for (int j = 0; j < 4; j++) begin
        job = new_job(MUT_NONE, MUT_NONE);
        job.symbols = (j == 0) ? 2 : 1;
        job.prbs = (j == 0) ? 20 : 2;
        job.exact_code = (j == 0 || j == 2) ? STATUS_INPUT_TIMEOUT : STATUS_OK;
        jobs.push_back(job);
      end
      append_job(0, chan_start, rx_start);
      while (rx_beats.size() > rx_start + 20) void'(rx_beats.pop_back());
      append_job(1, chan_start, rx_start);
      rx_beats[rx_start].after_job = 1;
      append_packet(1, jobs[2], MUT_NONE, 0, 2);
      build_extra_packet(0, jobs[2].seq - 16'd5, packet, 400);
      packet[300].timeout_gap = 1;
      foreach (packet[i]) rx_beats.push_back(packet[i]);
      append_packet(0, jobs[2], MUT_NONE, 0, 2);
      append_job(3, chan_start, rx_start);
      allowance_expect_rx[0] = rx_total(jobs[0]) - 20;
      allowance_expect_rx[1] = 0;
      play_phase("allowance cleared");
      if (allowance_checks < 2) begin
        $error("tb_input_buf: allowance cleared checked %0d allowances", allowance_checks);
        errors++;
      end
    end
    timeout_value = 2000;
    regs_inbuf_timeout = TIMEOUT_W'(timeout_value);

    // READY low on both streams for longer than the time-out: the rotation
    // stalls, the y FIFO fills and the channel reaches its lead, and the job
    // still ends OK
    timeout_value = 40;
    regs_inbuf_timeout = TIMEOUT_W'(timeout_value);
    clear_phase();
    begin
      job_s job;
      job = new_job(MUT_NONE, MUT_NONE);
      job.symbols = 2;
      job.prbs = 12;
      job.exact_code = STATUS_OK;
      jobs.push_back(job);
    end
    rot_stall = 1;
    fork
      run_phase("both streams held");
      begin
        repeat (1200) @(posedge clk);
        if (rx_seen != beats_held() || s_axis_chan_tready || s_axis_rx_tready) begin
          $error("tb_input_buf: both streams held: %0d samples taken, READY %b%b", rx_seen,
                 s_axis_chan_tready, s_axis_rx_tready);
          errors++;
        end
        rot_stall = 0;
      end
    join
    timeout_value = 2000;
    regs_inbuf_timeout = TIMEOUT_W'(timeout_value);

    // First error wins: an early short channel packet, then a lost sample packet
    clear_phase();
    begin
      job_s job;
      job = new_job(MUT_SHORT, MUT_LOST);
      job.chan_at = 2;
      job.exact_code = STATUS_LENGTH_ERROR;
      jobs.push_back(job);
      job = new_job(MUT_NONE, MUT_NONE);
      job.lead = 300;
      job.lead_chan = 1;
      jobs.push_back(job);
    end
    run_phase("first error");

    // Time-out in a packet and before a packet, on either stream. The gaps are
    // long enough to time the job out and short enough that the packet's late
    // beats come before the next job could time out in turn.
    timeout_value = 300;
    regs_inbuf_timeout = TIMEOUT_W'(timeout_value);
    chan_valid_percent = 80;
    rx_valid_percent = 80;
    qr_ready_percent = 60;
    rot_ready_percent = 60;
    clear_phase();
    for (int round = 0; round < 3; round++) begin
      for (int kind = 0; kind < 4; kind++) begin
        job_s job;
        job = new_job(
            (kind == 0) ? MUT_GAP : (kind == 2) ? MUT_LATE_START : MUT_NONE,
            (kind == 1) ? MUT_GAP : (kind == 3) ? MUT_LATE_START : MUT_NONE
        );
        job.symbols = 1;
        job.prbs = 1;
        job.gap = timeout_value + ((kind < 2) ? 200 : 150);
        job.exact_code = STATUS_INPUT_TIMEOUT;
        jobs.push_back(job);
        job = new_job(MUT_NONE, MUT_NONE);
        job.symbols = 1;
        job.prbs = 1;
        job.exact_code = STATUS_OK;
        jobs.push_back(job);
      end
    end
    run_phase("time-out");

    // A packet that stalls for good: the drain is given up after a second time-out
    for (int kind = 0; kind < 2; kind++) begin
      job_s job;
      clear_phase();
      job = new_job((kind == 0) ? MUT_GAP : MUT_NONE, (kind == 1) ? MUT_GAP : MUT_NONE);
      job.gap = 1000000;
      job.exact_code = STATUS_INPUT_TIMEOUT;
      jobs.push_back(job);
      run_phase("stalled packet");
    end

    // Long downstream stalls with a short time-out never time a job out
    timeout_value = 40;
    regs_inbuf_timeout = TIMEOUT_W'(timeout_value);
    clear_phase();
    for (int j = 0; j < 8; j++) begin
      job_s job;
      job = new_job(MUT_NONE, MUT_NONE);
      job.symbols = 2;
      job.prbs = 10;
      job.exact_code = STATUS_OK;
      jobs.push_back(job);
    end
    chan_valid_percent = 100;
    rx_valid_percent   = 100;
    fork
      run_phase("downstream stall");
      begin
        for (int stall = 0; stall < 12; stall++) begin
          repeat (50 + $urandom % 200) @(posedge clk);
          qr_stall  = (stall % 3 != 1);
          rot_stall = (stall % 3 != 2);
          repeat (500 + $urandom % 1500) @(posedge clk);
          qr_stall  = 0;
          rot_stall = 0;
        end
      end
    join
    qr_stall = 0;
    rot_stall = 0;

    // A sender that pauses while the block holds READY low is not timed out
    timeout_value = 40;
    regs_inbuf_timeout = TIMEOUT_W'(timeout_value);
    // (kind 0 and 1), nor one whose other stream keeps delivering (kind 2), nor
    // a slow sender whose gaps are each shorter than the time-out (kind 3).
    // In kind 0 the channel pauses at the first beat past its lead while the
    // stalled rotation holds the samples back, and in kind 1 the samples pause
    // at the first beat past the y FIFO.
    for (int kind = 0; kind < 4; kind++) begin
      job_s job;
      clear_phase();
      chan_valid_percent = 100;
      rx_valid_percent = 100;
      qr_ready_percent = 100;
      rot_ready_percent = 100;
      job = new_job(
          (kind == 3) ? MUT_SLOW : (kind != 1) ? MUT_PAUSE : MUT_NONE,
          (kind == 1) ? MUT_PAUSE : MUT_NONE
      );
      job.symbols = (kind == 3) ? 1 : 2;
      job.prbs = (kind == 3) ? 1 : 12;
      job.chan_at = (kind == 0) ? chan_lead_limit(Y_FIFO_SAMPLES) : 1;
      job.rx_at = beats_held();
      job.gap = (kind == 3) ? 30 : (kind == 2) ? 150 : 400;
      job.exact_code = STATUS_OK;
      jobs.push_back(job);
      qr_stall  = 0;
      rot_stall = (kind <= 1);
      fork
        run_phase("paused sender");
        begin
          repeat (1500) @(posedge clk);
          qr_stall  = 0;
          rot_stall = 0;
        end
      join
    end

    // Exactly INPUT_TIMEOUT cycles with READY high and no beat end the job, one
    // cycle fewer does not
    timeout_value = 100;
    regs_inbuf_timeout = TIMEOUT_W'(timeout_value);
    clear_phase();
    for (int kind = 0; kind < 2; kind++) begin
      job_s job;
      job = new_job((kind == 0) ? MUT_PAUSE : MUT_GAP, MUT_NONE);
      job.symbols = 1;
      job.prbs = 1;
      job.chan_at = (kind == 0) ? 10 : 9;
      job.gap = timeout_value - 1 + kind;
      job.lead = 40;
      job.lead_chan = 0;
      job.exact_code = (kind == 0) ? STATUS_OK : STATUS_INPUT_TIMEOUT;
      jobs.push_back(job);
    end
    jobs.push_back(new_job(MUT_NONE, MUT_NONE));
    run_phase("time-out boundary");

    // Time-out register at zero means 2^24
    regs_inbuf_timeout = '0;
    timeout_value = 1 << 24;
    clear_phase();
    begin
      job_s job;
      job = new_job(MUT_NONE, MUT_NONE);
      job.lead = 3000;
      job.exact_code = STATUS_OK;
      jobs.push_back(job);
    end
    run_phase("time-out zero");
    timeout_value = 2000;
    regs_inbuf_timeout = TIMEOUT_W'(timeout_value);

    // A sender that sends every PRB's channel beats before that PRB's samples
    clear_phase();
    chan_valid_percent = 100;
    rx_valid_percent   = 100;
    qr_ready_percent   = 100;
    rot_ready_percent  = 100;
    for (int j = 0; j < 4; j++) begin
      job_s job;
      job = new_job(MUT_NONE, MUT_NONE);
      job.symbols = 1 + j % 2;
      job.prbs = 3 + j;
      job.exact_code = STATUS_OK;
      jobs.push_back(job);
    end
    build_prb_serial();
    play_phase("channel first per PRB");

    // A channel sender exactly at its lead over slow samples
    clear_phase();
    begin
      job_s job;
      job = new_job(MUT_NONE, MUT_NONE);
      job.symbols = 2;
      job.prbs = 8;
      job.exact_code = STATUS_OK;
      jobs.push_back(job);
    end
    build_at_lead(0);
    play_phase("at the channel lead");
    if (bound_waits < 20) begin
      $error("tb_input_buf: the channel lead was reached only %0d times", bound_waits);
      errors++;
    end

    // A channel sender that always runs one beat past its lead. The lead bounds
    // only the job's own beats, so the next packet's start beat is taken in the
    // cycle after the job's final beat.
    clear_phase();
    for (int j = 0; j < 2; j++) begin
      job_s job;
      job = new_job(MUT_NONE, MUT_NONE);
      job.symbols = 1;
      job.prbs = (j == 0) ? 6 : 1;
      job.exact_code = STATUS_OK;
      jobs.push_back(job);
    end
    build_past_lead(0);
    begin
      int chan_start;
      int rx_start;
      append_job(1, chan_start, rx_start);
      chan_beats[chan_start].take_after = chan_beats[chan_start-1].take_after;
      chan_beats[chan_start].take_delay = SAMPLE_LEAD_DELAY;
    end
    play_phase("past the channel lead");

    // The samples lead by the y FIFO and one beat in the intake: with the
    // rotation stalled and no channel beat yet, exactly that many are taken
    clear_phase();
    begin
      job_s job;
      job = new_job(MUT_NONE, MUT_NONE);
      job.symbols = 2;
      job.prbs = 12;
      job.lead = phase_nr8 ? 1000 : 500;
      job.lead_chan = 0;
      job.exact_code = STATUS_OK;
      jobs.push_back(job);
    end
    rot_stall = 1;
    fork
      run_phase("sample lead");
      begin
        repeat (phase_nr8 ? 900 : 450) @(posedge clk);
        if (rx_seen != beats_held()) begin
          $error("tb_input_buf: %0d sample beats taken with the rotation stalled, expected %0d",
                 rx_seen, beats_held());
          errors++;
        end
        rot_stall = 0;
      end
    join

    // A sender that waits for the whole channel packet before its samples: the
    // channel stalls at its lead, the samples time out, the rest of the channel
    // packet is drained and the late y packet is dropped as stale by the next job
    timeout_value = 300;
    regs_inbuf_timeout = TIMEOUT_W'(timeout_value);
    clear_phase();
    begin
      job_s job;
      int   chan_start;
      int   rx_start;
      job = new_job(MUT_NONE, MUT_NONE);
      job.symbols = 2;
      job.prbs = 6;
      job.exact_code = STATUS_INPUT_TIMEOUT;
      jobs.push_back(job);
      job = new_job(MUT_NONE, MUT_NONE);
      job.symbols = 1;
      job.prbs = 2;
      job.exact_code = STATUS_OK;
      jobs.push_back(job);
      append_job(0, chan_start, rx_start);
      rx_beats[rx_start].need_other  = chan_start + chan_total(jobs[0]) - 1;
      rx_beats[rx_start].need_delay  = 1;
      rx_beats[rx_start].timeout_gap = 1;
      append_job(1, chan_start, rx_start);
      play_phase("channel packet first");
      // The job ends at its time-out, and the next job drops the rest of the
      // channel packet from the first cycle of its input
      if (chan_taken_at[chan_lead_start()] - chan_taken_at[chan_lead_start()-1] < timeout_value ||
          chan_taken_at[chan_lead_start()] < accept_at[1] ||
          chan_taken_at[chan_lead_start()] > accept_at[1] + 4) begin
        $error("tb_input_buf: channel beat after the lead taken %0d cycles after the one before",
               chan_taken_at[chan_lead_start()] - chan_taken_at[chan_lead_start()-1]);
        errors++;
      end
    end

    // R4-4 after a time-out: job A's channel packet is in and B's start beat is
    // parked, A's samples never come and it times out, and A's y packet arrives
    // once B has started and must be dropped as stale
    clear_phase();
    for (int j = 0; j < 3; j++) begin
      job_s job;
      job = new_job(MUT_NONE, MUT_NONE);
      job.symbols = 1;
      job.prbs = (j == 0) ? 2 : 1;
      job.exact_code = (j == 0) ? STATUS_INPUT_TIMEOUT : STATUS_OK;
      jobs.push_back(job);
    end
    begin
      int rx_start;
      for (int j = 0; j < 3; j++) begin
        append_packet(1, jobs[j], MUT_NONE, 0, j);
      end
      rx_start = rx_beats.size();
      for (int j = 0; j < 3; j++) begin
        append_packet(0, jobs[j], MUT_NONE, 0, j);
      end
      rx_beats[rx_start].after_job   = 1;
      rx_beats[rx_start].timeout_gap = 1;
    end
    play_phase("lead time-out stale");
    timeout_value = 2000;
    regs_inbuf_timeout = TIMEOUT_W'(timeout_value);

    // R4-4 with an abort, before and after A's y packet has started
    for (int variant = 0; variant < 2; variant++) begin
      abort_lead(variant);
    end

    // Flush in the middle of packets. The next jobs' packets are queued at once,
    // so a drained packet that lacks its TLAST must stop at their start bit.
    for (int round = 0; round < 5; round++) begin
      int guard;
      int old_jobs;
      clear_phase();
      chan_valid_percent = 70;
      rx_valid_percent   = 70;
      qr_ready_percent   = 50;
      rot_ready_percent  = 50;
      for (int j = 0; j < ((round == 0) ? 1 : 3); j++) begin
        job_s job;
        job = (round == 0) ? new_job(MUT_NO_TLAST, MUT_NO_TLAST) : new_job(MUT_NONE, MUT_NONE);
        job.symbols = 2;
        job.prbs = 6;
        jobs.push_back(job);
      end
      build_phase();
      model_phase();
      drivers_on = 1;
      repeat (((round == 0) ? 60 : 100) + $urandom % ((round == 0) ? 40 : 400)) @(posedge clk);
      jp_flush <= 1'b1;
      flushing = 1;
      @(posedge clk);
      expect_groups.delete();
      expect_rx.delete();
      expect_done.delete();
      old_jobs = jobs.size();
      job_next = 1 << 30;
      for (int j = 0; j < 4; j++) begin
        jobs.push_back(new_job(pick_mutation(), MUT_NONE));
      end
      jobs.push_back(new_job(MUT_NONE, MUT_NONE));
      for (int j = old_jobs; j < jobs.size(); j++) begin
        append_packet(1, jobs[j], jobs[j].chan_mutation, jobs[j].chan_at, j);
        append_packet(0, jobs[j], jobs[j].rx_mutation, jobs[j].rx_at, j);
      end
      guard = 0;
      repeat (3) @(posedge clk);
      while (!inbuf_idle) begin
        @(posedge clk);
        guard++;
        if (guard > 50000) begin
          $fatal(1, "tb_input_buf: flush never went idle");
        end
      end
      jp_flush <= 1'b0;
      @(posedge clk);
      flushing = 0;

      // New jobs see the old packets as stale
      model_chan_cursor = 0;
      model_rx_cursor = 0;
      for (int j = old_jobs; j < jobs.size(); j++) begin
        model_job(j);
      end
      check_leftover($sformatf("flush round %0d", round));
      jobs_done = old_jobs;
      job_next = old_jobs;
      guard = 0;
      while (jobs_done < jobs.size() || expect_groups.size() != 0 || expect_rx.size() != 0) begin
        @(posedge clk);
        guard++;
        if (guard > PHASE_GUARD) begin
          $fatal(1, "tb_input_buf: jobs after flush stuck");
        end
      end
      $display("tb_input_buf: flush round %0d passed at cycle %0d", round, cycle);
    end

    // Reset in the middle of traffic, then a job and beats in the first cycle after it
    for (int round = 0; round < 3; round++) begin
      clear_phase();
      for (int j = 0; j < 4; j++) begin
        jobs.push_back(new_job(pick_mutation(), pick_mutation()));
      end
      build_phase();
      model_phase();
      drivers_on = 1;
      repeat (50 + $urandom % 600) @(posedge clk);
      do_reset(2 + $urandom % 4);
      for (int j = 0; j < 6; j++) begin
        jobs.push_back(new_job(pick_mutation(), pick_mutation()));
      end
      jobs.push_back(new_job(MUT_NONE, MUT_NONE));
      run_phase("after reset");
    end

    // Reset with words in the channel FIFO, and beats of new jobs on both
    // streams from the first cycle after the reset
    for (int round = 0; round < 2; round++) begin
      int guard;
      clear_phase();
      chan_valid_percent = 100;
      rx_valid_percent   = 100;
      qr_ready_percent   = 100;
      rot_ready_percent  = 100;
      begin
        job_s job;
        job = new_job(MUT_NONE, MUT_NONE);
        job.symbols = 1;
        job.prbs = 6;
        job.lead = 400;
        job.lead_chan = 1;
        jobs.push_back(job);
      end
      build_phase();
      model_phase();
      drivers_on = 1;
      guard = 0;
      while (dut.chan_level < 8 + 8 * round) begin
        @(posedge clk);
        guard++;
        if (guard > 5000) begin
          $fatal(1, "tb_input_buf: channel FIFO never filled before the reset");
        end
      end
      drivers_on = 0;
      rst_n <= 1'b0;
      repeat (2 + round) @(posedge clk);
      clear_phase();
      for (int j = 0; j < 3; j++) begin
        job_s job;
        job = new_job(MUT_NONE, MUT_NONE);
        job.lead = (j == 0) ? 0 : 60;
        job.lead_chan = 1;
        job.exact_code = STATUS_OK;
        jobs.push_back(job);
      end
      build_phase();
      chan_beats[0].gap = 0;
      rx_beats[0].gap   = 0;
      rst_n <= 1'b1;
      #1;
      s_axis_chan_tvalid <= 1'b1;
      s_axis_chan_tdata  <= chan_beats[0].data;
      s_axis_chan_tlast  <= chan_beats[0].last;
      s_axis_chan_tuser  <= chan_beats[0].user[CHAN_TUSER_W-1:0];
      s_axis_rx_tvalid   <= 1'b1;
      s_axis_rx_tdata    <= rx_beats[0].data;
      s_axis_rx_tlast    <= rx_beats[0].last;
      s_axis_rx_tuser    <= rx_beats[0].user;
      play_phase("reset with channel lead");
    end

    // Stale packets dropped while the job's channel packet waits at its lead,
    // and a stale channel packet longer than the lead dropped at full rate
    // before any sample
    clear_phase();
    for (int kind = 0; kind < 2; kind++) begin
      job_s job;
      job = new_job((kind == 1) ? MUT_STALE_BEFORE : MUT_NONE,
                    (kind == 0) ? MUT_STALE_BEFORE : MUT_NONE);
      job.symbols = 2;
      job.prbs = 6;
      job.stale_age = (kind == 0) ? 2 : 32768;
      job.stale_length = (kind == 0) ? 20 : 3 * chan_lead_start();
      job.exact_code = STATUS_OK;
      jobs.push_back(job);
    end
    for (int j = 0; j < 2; j++) begin
      int chan_start;
      int rx_start;
      int own_start;
      append_job(j, chan_start, rx_start);
      own_start = chan_start + ((j == 1) ? jobs[j].stale_length : 0);
      chan_beats[chan_start].after_job = j;
      rx_beats[rx_start].after_job = j;
      rx_beats[rx_start].gap = 400;
      for (int i = chan_start + 1; i < own_start; i++) begin
        chan_beats[i].no_stall = 1;
      end
      for (int i = own_start + 2; i < own_start + chan_lead_start(); i++) begin
        chan_beats[i].no_stall = 1;
      end
    end
    play_phase("stale during the lead");

    // Release after a failed status write
    for (int variant = 0; variant < 3; variant++) begin
      for (int streams = 1; streams < 4; streams++) begin
        release_phase(variant, 2'(streams));
      end
    end

    // A stale start beat on both streams in the first cycle after a reset
    drivers_on = 0;
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    clear_phase();
    begin
      job_s job;
      beat_s packet[$];
      int chan_start;
      int rx_start;
      job = new_job(MUT_NONE, MUT_NONE);
      job.exact_code = STATUS_OK;
      jobs.push_back(job);
      build_extra_packet(1, job.seq - 16'd3, packet, 5);
      foreach (packet[i]) chan_beats.push_back(packet[i]);
      build_extra_packet(0, job.seq + SEQ_W'(SEQ_WINDOW + 1), packet, 5);
      foreach (packet[i]) rx_beats.push_back(packet[i]);
      append_job(0, chan_start, rx_start);
    end
    rst_n <= 1'b1;
    #1;
    s_axis_chan_tvalid <= 1'b1;
    s_axis_chan_tdata  <= chan_beats[0].data;
    s_axis_chan_tlast  <= chan_beats[0].last;
    s_axis_chan_tuser  <= chan_beats[0].user[CHAN_TUSER_W-1:0];
    s_axis_rx_tvalid   <= 1'b1;
    s_axis_rx_tdata    <= rx_beats[0].data;
    s_axis_rx_tlast    <= rx_beats[0].last;
    s_axis_rx_tuser    <= rx_beats[0].user;
    play_phase("stale beat after reset");
    if (stale_seen[1] != 1 || stale_seen[0] != 1) begin
      $error("tb_input_buf: stale beats after reset counted %0d and %0d, expected 1 each",
             stale_seen[1], stale_seen[0]);
      errors++;
    end


    // The allowance saturates at 2^20 - 1. After a reset, which clears it,
    // rejected jobs of 14 symbols of 273 PRBs time out without a beat, and
    // each adds its whole packet lengths.
    timeout_value = 20;
    regs_inbuf_timeout = TIMEOUT_W'(timeout_value);
    do_reset(2);
    @(posedge clk);
    if (dut.u_chan_drain.allowance_q != '0 || dut.u_rx_drain.allowance_q != '0) begin
      $error("tb_input_buf: allowance %0d and %0d after a reset", dut.u_chan_drain.allowance_q,
             dut.u_rx_drain.allowance_q);
      errors++;
    end
    begin
      longint chan_sum;
      longint rx_sum;
      longint limit;
      chan_sum = 0;
      rx_sum = 0;
      limit = (longint'(1) << DRAIN_W) - 1;
      for (int j = 0; j < 24; j++) begin
        job_s job;
        job = new_job(MUT_LOST, MUT_LOST);
        job.symbols = SYMBOLS_PER_SLOT;
        job.prbs = MAX_PRBS;
        job.reject = 1;
        job.exact_code = STATUS_INPUT_TIMEOUT;
        jobs.push_back(job);
        chan_sum += chan_total(job);
        rx_sum += rx_total(job);
        allowance_expect_chan[j] = int'((chan_sum > limit) ? limit : chan_sum);
        allowance_expect_rx[j]   = int'((rx_sum > limit) ? limit : rx_sum);
      end
      run_phase("allowance saturation");
      if (allowance_checks < 48 || allowance_expect_rx[23] != int'(limit)) begin
        $error("tb_input_buf: saturation checked %0d allowances", allowance_checks);
        errors++;
      end
    end
    timeout_value = 2000;
    regs_inbuf_timeout = TIMEOUT_W'(timeout_value);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors = 0;
    monitor_cycle = 0;
    jp_cfg = '0;
    jp_flush = 1'b0;
    jp_inbuf_discard = 1'b0;
    jp_inbuf_drop = 1'b0;
    stale_total = 0;
    drop_stalls = 0;
    jp_inbuf_slot = '0;
    drivers_on = 0;
    flushing = 0;
    qr_stall = 0;
    rot_stall = 0;
    chan_valid_percent = 100;
    rx_valid_percent = 100;
    qr_ready_percent = 100;
    rot_ready_percent = 100;
    timeout_value = 2000;
    regs_inbuf_timeout = TIMEOUT_W'(timeout_value);
    seq_now = 16'hfff0;
    s_axis_chan_tdata = '0;
    s_axis_chan_tlast = 1'b0;
    s_axis_chan_tuser = '0;
    s_axis_rx_tdata = '0;
    s_axis_rx_tlast = 1'b0;
    s_axis_rx_tuser = '0;
    clear_phase();
    // An explicit falling edge, so that reset acts from any initial state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Every phase at NR = 4, then at NR = 8, then the phases of eight antennas
    nr8_percent = 0;
    phase_nr8   = 0;
    nr8_groups  = 0;
    nr8_samples = 0;
    run_suite();
    phase_nr8 = 1;
    run_suite();
    phase_nr8 = 0;
    nr8_suite();

    $display("tb_input_buf: %0d stale packets counted in all", stale_total);
    $display("tb_input_buf: codes seen OK %0d LENGTH %0d FRAMING %0d TIMEOUT %0d NR_MISMATCH %0d",
             code_seen[0], code_seen[3], code_seen[4], code_seen[5], code_seen[7]);
    $display("tb_input_buf: %0d groups and %0d samples at NR = 8", nr8_groups, nr8_samples);
    if (code_seen[STATUS_LENGTH_ERROR] == 0 || code_seen[STATUS_FRAMING_ERROR] == 0 ||
        code_seen[STATUS_INPUT_TIMEOUT] == 0 || code_seen[STATUS_NR_MISMATCH] == 0 ||
        nr8_groups == 0 || nr8_samples == 0) begin
      $error("tb_input_buf: an error code was never produced");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "tb_input_buf: %0d errors", errors);
    end
    $finish;
  end

endmodule
