// A-priori path unit test: intake, FIFO and unpacker against a reference written from the interface chapter
module tb_input_apri;
  import dsd_pkg::*;

  localparam int WATCHDOG_CYCLES = 4000000;
  localparam int PHASE_GUARD = 600000;
  localparam int BEATS_HELD = APRI_HELD_BEATS;
  localparam int ALLOWANCE_MAX = (1 << DRAIN_W) - 1;
  localparam int RES_PER_PRB = GROUP_RES * GROUPS_PER_PRB;
  localparam int NEVER = 1 << 30;

  // How a job's input ends
  localparam int END_NONE = 0;
  localparam int END_FINISH = 1;
  localparam int END_FRAMING = 2;
  localparam int END_TIMEOUT = 3;
  localparam int END_FLUSH = 4;
  localparam int END_RESET = 5;

  // Cut injected by the testbench once the stream has gone quiet
  localparam int CUT_NONE = 0;
  localparam int CUT_FRAMING = 1;
  localparam int CUT_FLUSH = 2;
  localparam int CUT_RESET = 3;

  // What the reference made of a taken beat
  localparam int CLS_NONE = 0;
  localparam int CLS_KEPT = 1;
  localparam int CLS_TAKEN = 2;
  localparam int CLS_DROPPED = 3;
  localparam int CLS_COVERED = 4;
  localparam int CLS_DRAINED = 5;
  localparam int CLS_DISCARDED = 6;
  localparam int CLS_LOST = 7;

  // Reference phases of a job on the stream
  localparam int PH_SEEK = 0;
  localparam int PH_STRAY = 1;
  localparam int PH_TAKE = 2;
  localparam int PH_LONG = 3;
  localparam int PH_DRAIN = 4;
  localparam int PH_ENDED = 5;
  localparam int PH_HELD = 6;

  typedef struct {
    logic [AXIS_W-1:0] data;
    logic [AXIS_BYTES-1:0] keep;
    logic last;
    logic start;
    logic [SEQ_W-1:0] seq;
    int gap;
    // Offered once job gate_accept has been accepted and job gate_end has ended
    int gate_accept;
    int gate_end;
    bit drop_window;
    bit lost_in_reset;
  } send_s;

  typedef struct {
    logic [AXIS_W-1:0] data;
    logic last;
    logic start;
    logic [SEQ_W-1:0] seq;
    longint cycle;
    bit drop_mode;
    int epoch;
    int cls;
  } taken_s;

  typedef struct {
    logic [SEQ_W-1:0] seq;
    bit iterative;
    bit reject;
    int ns;
    logic [MAX_LAYERS-1:0][1:0] mods;
    int symbols;
    int prbs;
    int other_delay;
    int cut_kind;
    int cut_beats;
    bit expect_timeout;
    int discard_cycles;
    // Observed
    bit accepted;
    longint accept_cycle;
    longint end_cycle;
    int end_kind;
    int slot;
    int epoch;
    bit seen_newer;
    bit seen_length;
    bit seen_started;
    bit flushed;
    longint others_cycle;
    longint expire_cycle;
    longint discard_cycle;
    int records_seen;
    // Reference
    int kept_first;
    int kept_count;
    bit ref_newer;
    bit ref_length;
    bit ref_started;
    bit ref_ended;
  } job_s;

  typedef struct {
    apri_rec_t rec;
    int job;
    int re;
  } record_s;

  logic clk;
  logic rst_n;
  int errors;
  longint cycle;

  logic s_axis_apri_tvalid;
  logic s_axis_apri_tready;
  logic [AXIS_W-1:0] s_axis_apri_tdata;
  logic [AXIS_BYTES-1:0] s_axis_apri_tkeep;
  logic s_axis_apri_tlast;
  logic [APRI_TUSER_W-1:0] s_axis_apri_tuser;
  job_cfg_t [NUM_SLOTS-1:0] jp_cfg;
  apri_cfg_t [NUM_SLOTS-1:0] jp_apri_cfg;
  logic run_q;
  logic accept;
  logic [SLOT_W-1:0] accept_slot;
  logic active_q;
  logic finish;
  logic flush_q;
  logic abandon_framing_q;
  logic abandon_timeout_q;
  logic discard_q;
  logic started;
  logic newer;
  logic length_error;
  logic done;
  logic idle;
  logic ready_owed;
  logic fresh;
  logic take;
  logic covered;
  logic inbuf_rot_apri_valid;
  logic rot_inbuf_apri_ready;
  apri_rec_t inbuf_rot_apri;
  logic health_dropped;
  logic [$clog2(AXIS_LLRS+1)-1:0] health_clamped;

  dsd_input_apri_path dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .s_axis_apri_tvalid       (s_axis_apri_tvalid),
      .s_axis_apri_tready       (s_axis_apri_tready),
      .s_axis_apri_tdata        (s_axis_apri_tdata),
      .s_axis_apri_tkeep        (s_axis_apri_tkeep),
      .s_axis_apri_tlast        (s_axis_apri_tlast),
      .s_axis_apri_tuser        (s_axis_apri_tuser),
      .jp_cfg                   (jp_cfg),
      .jp_apri_cfg              (jp_apri_cfg),
      .ctrl_apri_run            (run_q),
      .ctrl_apri_accept         (accept),
      .ctrl_apri_slot           (accept_slot),
      .ctrl_apri_active         (active_q),
      .ctrl_apri_finish         (finish),
      .ctrl_apri_others_ended   (others_ended_q),
      .ctrl_apri_others_busy    (1'b0),
      .ctrl_apri_flush          (flush_q),
      .ctrl_apri_abandon_framing(abandon_framing_q),
      .ctrl_apri_abandon_timeout(abandon_timeout_q),
      .ctrl_apri_discard        (discard_q),
      .ctrl_apri_drop           (discard_q),
      .apri_ctrl_started        (started),
      .apri_ctrl_newer          (newer),
      .apri_ctrl_length_error   (length_error),
      .apri_ctrl_done           (done),
      .apri_ctrl_idle           (idle),
      .apri_ctrl_ready_owed     (ready_owed),
      .apri_ctrl_fresh          (fresh),
      .apri_ctrl_take           (take),
      .apri_ctrl_covered        (covered),
      .inbuf_rot_apri_valid     (inbuf_rot_apri_valid),
      .rot_inbuf_apri_ready     (rot_inbuf_apri_ready),
      .inbuf_rot_apri           (inbuf_rot_apri),
      .inbuf_health_apri_dropped(health_dropped),
      .inbuf_health_apri_clamped(health_clamped)
  );

  // Phase stimulus and what was seen
  send_s sends[$];
  int send_next;
  int send_wait;
  job_s jobs[$];
  taken_s taken[$];
  record_s records[$];
  logic [AXIS_W-1:0] kept_beats[$];
  bit port_ready[$];
  bit port_valid[$];
  int port_taken[$];
  longint phase_start;
  int epoch;

  // Controller state: the input buffer's part, played by the testbench
  int job_next;
  int job_now;
  int last_ended;
  bit offer_q;
  int offer_wait;
  longint quiet_since;
  longint blocked_since;
  int timeout_limit;
  int timeout_count;
  bit flush_wanted;
  longint flush_since;
  int discard_left;
  bit phase_on;
  logic may_end_q;
  logic others_ended_q;
  logic [SLOT_W-1:0] offer_slot_q;
  int ready_percent;
  int rotation_job[$];
  int rotation_re;
  int dropped_seen;
  int clamped_seen;
  int lead_checks;
  int lead_full_seen;
  bit lead_check_on;

  // Clock, reset and watchdog
  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_input_apri: watchdog at cycle %0d", cycle);
    end
  end

  // No job runs in reset, so every job event, record and health event is low.
  // The check starts at the second edge, as in the checker, because flops whose
  // reset starts low take it only at the first clock.
  always @(posedge clk) begin
    if (cycle > 0 && !rst_n &&
        (started || newer || length_error || take || fresh || ready_owed || covered ||
         inbuf_rot_apri_valid || health_dropped || health_clamped != '0)) begin
      $error("tb_input_apri: job event, record or health event in reset");
      errors++;
    end
  end

  // Layout helpers
  function automatic int mod_bits(logic [1:0] mod);
    return 2 * (int'(mod) + 1);
  endfunction

  function automatic int llrs_per_re(job_s job);
    int n = 0;
    for (int layer = 0; layer < job.ns; layer++) n += mod_bits(job.mods[layer]);
    return n;
  endfunction

  function automatic int job_res(job_s job);
    return job.symbols * job.prbs * RES_PER_PRB;
  endfunction

  function automatic int job_beats(job_s job);
    return (job_res(job) * llrs_per_re(job) + AXIS_LLRS - 1) / AXIS_LLRS;
  endfunction

  function automatic apri_byte_t convert(logic [7:0] value);
    apri_byte_t result;
    result.sign = value[7];
    if (value == 8'h80) result.magnitude = 7'd127;
    else if (value[7]) result.magnitude = 7'(-value);
    else result.magnitude = value[6:0];
    return result;
  endfunction

  // Descriptor fields the unit reads, placed in the slot of the accepted job
  task automatic place_job(int index, int slot);
    job_cfg_t cfg;
    cfg = '0;
    cfg.seq = jobs[index].seq;
    cfg.reject = jobs[index].reject;
    cfg.ns = 3'(jobs[index].ns);
    cfg.nt = 3'(jobs[index].ns);
    for (int layer = 0; layer < MAX_LAYERS; layer++)
      cfg.mod[layer] = mod_e'(jobs[index].mods[layer]);
    cfg.sym_count = SYM_W'(jobs[index].symbols);
    cfg.prb_count = PRB_W'(jobs[index].prbs);
    jp_cfg[slot] <= cfg;
    jp_apri_cfg[slot].iterative <= jobs[index].iterative;
    jp_apri_cfg[slot].scale <= 8'h40;
    offer_slot_q <= SLOT_W'(slot);
  endtask

  // Job control: offer, finish, cuts, time-out, flush and discard
  assign accept = offer_q && run_q && !active_q && !flush_q;
  assign accept_slot = offer_slot_q;
  assign finish = active_q && !flush_q && done && may_end_q;

  function automatic bit next_send_open(int job);
    if (send_next >= sends.size()) return 1'b0;
    return sends[send_next].gate_accept <= job;
  endfunction

  // A plain job ends once the stream has nothing more for it and its last beat is judged
  function automatic bit plain_may_end();
    return (!next_send_open(job_now) || (cycle - blocked_since >= 3)) && (cycle - quiet_since >= 3);
  endfunction

  // A slot is taken again only once the rotation has all records of its last job
  function automatic bit slot_busy(int slot);
    foreach (rotation_job[index]) begin
      if (jobs[rotation_job[index]].slot == slot) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit job_ended(int job);
    if (job < 0) return 1'b1;
    if (job >= jobs.size()) return 1'b0;
    return jobs[job].end_kind != END_NONE;
  endfunction

  always @(posedge clk) begin
    if (phase_on && rst_n) begin
      bit restart;
      bit expire;
      bit other_taking;

      // Time-out, over this unit's terms and the other streams, which take a beat every
      // cycle until their delay has passed
      other_taking = active_q && !flush_q &&
                     (cycle < jobs[job_now].accept_cycle + jobs[job_now].other_delay) &&
                     jobs[job_now].end_kind == END_NONE;
      restart = take || other_taking || (flush_q && fresh);
      expire = 1'b0;
      if (accept || restart) begin
        timeout_count = 0;
      end else if ((flush_q || !covered) && ready_owed && (active_q || flush_q)) begin
        if (timeout_count + 1 >= timeout_limit) begin
          expire = 1'b1;
          timeout_count = 0;
        end else begin
          timeout_count++;
        end
      end
      abandon_timeout_q <= expire;
      // The stand-in streams end their packets once their delay has passed
      others_ended_q <= active_q && !accept && !finish && !flush_q &&
                        (cycle + 1 >= jobs[job_now].accept_cycle + jobs[job_now].other_delay);
      if (others_ended_q && active_q && jobs[job_now].others_cycle < 0) begin
        jobs[job_now].others_cycle = cycle;
      end
      may_end_q <= active_q && !accept && !finish &&
                   (cycle + 1 >= jobs[job_now].accept_cycle + jobs[job_now].other_delay) &&
                   (jobs[job_now].iterative || plain_may_end());
      abandon_framing_q <= active_q && !flush_q && newer;

      if (active_q && !flush_q) begin
        if (newer) jobs[job_now].seen_newer = 1'b1;
        if (length_error) jobs[job_now].seen_length = 1'b1;
        if (started) jobs[job_now].seen_started = 1'b1;
        if (expire && jobs[job_now].end_kind == END_NONE) begin
          jobs[job_now].expire_cycle = cycle;
          jobs[job_now].end_kind = END_TIMEOUT;
          jobs[job_now].end_cycle = cycle + 1;
        end
      end

      // Accept and finish
      if (accept) begin
        jobs[job_next].accepted = 1'b1;
        jobs[job_next].accept_cycle = cycle;
        jobs[job_next].slot = int'(offer_slot_q);
        jobs[job_next].epoch = epoch;
        if (jobs[job_next].iterative && !jobs[job_next].reject) rotation_job.push_back(job_next);
        job_now = job_next;
        job_next++;
        active_q <= 1'b1;
        offer_q  <= 1'b0;
        offer_wait = 1 + $urandom % 4;
      end else if (finish) begin
        active_q <= 1'b0;
        if (jobs[job_now].end_kind == END_NONE) begin
          jobs[job_now].end_kind  = END_FINISH;
          jobs[job_now].end_cycle = cycle;
        end
        last_ended   = job_now;
        discard_left = jobs[job_now].discard_cycles;
        if (discard_left > 0) begin
          jobs[job_now].discard_cycle = cycle + 2;
        end
      end

      // Cuts once the stream has gone quiet after the job's beats
      if (active_q && !flush_q && jobs[job_now].end_kind == END_NONE &&
          jobs[job_now].cut_kind != CUT_NONE && taken.size() >= jobs[job_now].cut_beats &&
          cycle - quiet_since >= 4 && cycle >= jobs[job_now].accept_cycle + 4) begin
        case (jobs[job_now].cut_kind)
          CUT_FRAMING: begin
            abandon_framing_q <= 1'b1;
            jobs[job_now].end_kind  = END_FRAMING;
            jobs[job_now].end_cycle = cycle + 1;
          end
          CUT_FLUSH: begin
            flush_q  <= 1'b1;
            active_q <= 1'b0;
            flush_since = cycle + 1;
            jobs[job_now].end_kind = END_FLUSH;
            jobs[job_now].end_cycle = cycle + 1;
            last_ended = job_now;
          end
          default: ;
        endcase
      end

      // The flush lasts until the unit is idle, and takes every queued record with it
      if (flush_q && cycle >= flush_since + 4 && idle) begin
        flush_q <= 1'b0;
      end
      if (flush_q) begin
        foreach (rotation_job[index]) jobs[rotation_job[index]].flushed = 1'b1;
        rotation_job.delete();
        rotation_re = 0;
      end

      // Discard and drop between jobs after a failed status write
      discard_q <= 1'b0;
      if (!active_q && !accept && discard_left > 0 && cycle >= jobs[last_ended].end_cycle + 2) begin
        discard_q <= 1'b1;
        discard_left--;
      end

      // Offer the next job
      if (!offer_q && !active_q && !flush_q && !discard_q && discard_left == 0 &&
          job_next < jobs.size() && job_ended(
              job_next - 1
          ) && !slot_busy(
              job_next % NUM_SLOTS
          )) begin
        if (offer_wait > 0) begin
          offer_wait--;
        end else begin
          place_job(job_next, job_next % NUM_SLOTS);
          offer_q <= 1'b1;
        end
      end
    end
  end

  // Sender
  function automatic bit send_allowed(send_s item);
    if (item.drop_window) return discard_q;
    return (job_next > item.gate_accept) && job_ended(item.gate_end);
  endfunction

  always @(posedge clk) begin
    if (phase_on) begin
      if (s_axis_apri_tvalid && s_axis_apri_tready && rst_n) begin
        taken_s beat;
        beat.data = s_axis_apri_tdata;
        beat.last = s_axis_apri_tlast;
        beat.start = s_axis_apri_tuser[0];
        beat.seq = s_axis_apri_tuser[SEQ_W:1];
        beat.cycle = cycle;
        beat.drop_mode = discard_q && !active_q;
        beat.epoch = epoch;
        beat.cls = CLS_NONE;
        taken.push_back(beat);
        quiet_since = cycle;
        send_next++;
        send_wait = (send_next < sends.size()) ? sends[send_next].gap : 0;
        s_axis_apri_tvalid <= 1'b0;
      end
      if (s_axis_apri_tvalid && !s_axis_apri_tready) begin
        if (blocked_since == NEVER) blocked_since = cycle;
      end else begin
        blocked_since = NEVER;
      end
      port_ready.push_back(s_axis_apri_tready);
      port_valid.push_back(s_axis_apri_tvalid);
      port_taken.push_back((s_axis_apri_tvalid && s_axis_apri_tready) ? taken.size() - 1 : -1);

      if (!(s_axis_apri_tvalid && !s_axis_apri_tready) && send_next < sends.size()) begin
        if (send_wait > 0) begin
          send_wait--;
        end else if (send_allowed(sends[send_next])) begin
          s_axis_apri_tvalid <= 1'b1;
          s_axis_apri_tdata  <= sends[send_next].data;
          s_axis_apri_tkeep  <= sends[send_next].keep;
          s_axis_apri_tlast  <= sends[send_next].last;
          s_axis_apri_tuser  <= {sends[send_next].seq, sends[send_next].start};
        end
      end
    end
  end

  // Rotation: takes records with random backpressure and tags each with its job and RE
  always @(posedge clk) begin
    if (phase_on && rst_n) begin
      if (inbuf_rot_apri_valid && rot_inbuf_apri_ready) begin
        record_s seen;
        if (rotation_job.size() == 0) begin
          $error("tb_input_apri: record at cycle %0d with no iterative job in input", cycle);
          errors++;
        end else begin
          seen.rec = inbuf_rot_apri;
          seen.job = rotation_job[0];
          seen.re  = rotation_re;
          records.push_back(seen);
          jobs[seen.job].records_seen++;
          rotation_re++;
          if (rotation_re == job_res(jobs[seen.job])) begin
            void'(rotation_job.pop_front());
            rotation_re = 0;
          end
        end
      end
      rot_inbuf_apri_ready <= ($urandom % 100) < ready_percent;
      if (health_dropped) dropped_seen++;
      clamped_seen += int'(health_clamped);
    end
  end

  // Held beats at the ports: every kept beat taken and not yet used up by the rotation
  int lead_kept_taken;
  int lead_used;
  int lead_records;
  always @(posedge clk) begin
    if (phase_on && rst_n && lead_check_on) begin
      int n;
      int held;
      n = llrs_per_re(jobs[job_now]);
      held = lead_kept_taken - lead_used;
      if (s_axis_apri_tvalid && lead_kept_taken > 0) begin
        lead_checks++;
        if (held >= BEATS_HELD) lead_full_seen++;
        if (s_axis_apri_tready != (held < BEATS_HELD)) begin
          $error("tb_input_apri: READY %0d with %0d beats held at cycle %0d", s_axis_apri_tready,
                 held, cycle);
          errors++;
        end
      end
      if (s_axis_apri_tvalid && s_axis_apri_tready) lead_kept_taken++;
      if (inbuf_rot_apri_valid && rot_inbuf_apri_ready) begin
        lead_records++;
        // A beat is used up when every RE with an LLR in it has been taken
        lead_used = (lead_records == job_res(jobs[job_now])) ?
            job_beats(jobs[job_now]) : (lead_records * n) / AXIS_LLRS;
      end
    end
  end

  // Stimulus
  function automatic logic [AXIS_W-1:0] random_data(int clamp_percent);
    logic [AXIS_W-1:0] data;
    for (int index = 0; index < AXIS_BYTES; index++) begin
      if (($urandom % 100) < clamp_percent) data[8*index+:8] = 8'h80;
      else data[8*index+:8] = 8'($urandom);
    end
    return data;
  endfunction

  function automatic send_s make_send(logic [AXIS_W-1:0] data, bit last, bit start,
                                      logic [SEQ_W-1:0] seq, int gate_accept);
    send_s item;
    item.data = data;
    item.keep = '1;
    item.last = last;
    item.start = start;
    item.seq = start ? seq : SEQ_W'($urandom);
    item.gap = ($urandom % 4 == 0) ? $urandom % 3 : 0;
    item.gate_accept = gate_accept;
    item.gate_end = -1;
    item.drop_window = 1'b0;
    item.lost_in_reset = 1'b0;
    return item;
  endfunction

  // A packet of length beats numbered seq; the last beat's TKEEP marks its LLRs
  task automatic add_packet(logic [SEQ_W-1:0] seq, int length, int gate_accept, int llrs = 0,
                            int clamp_percent = 8, bit with_tlast = 1'b1);
    for (int beat = 0; beat < length; beat++) begin
      send_s item;
      item = make_send(
          random_data(
              clamp_percent
          ),
          with_tlast && (beat == length - 1),
          beat == 0,
          seq,
          gate_accept
      );
      if (beat == length - 1 && llrs > 0 && llrs % AXIS_LLRS != 0) begin
        item.keep = AXIS_BYTES'((1 << (llrs % AXIS_LLRS)) - 1);
      end
      sends.push_back(item);
    end
  endtask

  function automatic job_s new_job(logic [SEQ_W-1:0] seq, bit iterative, int n_pairs = 0);
    job_s job;
    job = '{default: 0};
    job.seq = seq;
    job.iterative = iterative;
    job.ns = 1 + $urandom % MAX_LAYERS;
    for (int layer = 0; layer < MAX_LAYERS; layer++) job.mods[layer] = 2'($urandom);
    if (n_pairs > 0) set_pairs(job, n_pairs);
    job.symbols = 1 + $urandom % 2;
    job.prbs = 1 + $urandom % 3;
    job.other_delay = $urandom % 40;
    job.expire_cycle = -1;
    job.discard_cycle = -1;
    job.others_cycle = -1;
    return job;
  endfunction

  // Layers and modulations giving n = 2 * pairs LLRs per RE
  function automatic void set_pairs(ref job_s job, input int pairs);
    int left;
    int layers;
    do begin
      layers = 1 + $urandom % MAX_LAYERS;
    end while (layers > pairs || 4 * layers < pairs);
    job.ns = layers;
    left   = pairs;
    for (int layer = 0; layer < layers; layer++) begin
      int low;
      int high;
      int take_pairs;
      low = left - 4 * (layers - layer - 1);
      if (low < 1) low = 1;
      high = left - (layers - layer - 1);
      if (high > 4) high = 4;
      take_pairs = low + $urandom % (high - low + 1);
      job.mods[layer] = 2'(take_pairs - 1);
      left -= take_pairs;
    end
  endfunction

  // Phase run
  task automatic clear_phase();
    sends.delete();
    jobs.delete();
    taken.delete();
    records.delete();
    kept_beats.delete();
    port_ready.delete();
    port_valid.delete();
    port_taken.delete();
    rotation_job.delete();
    rotation_re = 0;
    send_next = 0;
    send_wait = 0;
    job_next = 0;
    job_now = 0;
    last_ended = -1;
    offer_wait = 2;
    quiet_since = cycle;
    blocked_since = NEVER;
    timeout_count = 0;
    discard_left = 0;
    dropped_seen = 0;
    clamped_seen = 0;
    lead_check_on = 1'b0;
    phase_start = cycle;
    epoch = 0;
  endtask

  task automatic play_phase(string name, int rotation_ready_percent);
    longint guard;
    ready_percent = rotation_ready_percent;
    phase_start = cycle;
    phase_on = 1'b1;
    guard = cycle + PHASE_GUARD;
    while (!(job_next == jobs.size() && !active_q && !flush_q && !offer_q &&
             send_next == sends.size() && rotation_job.size() == 0 && discard_left == 0 &&
             cycle - quiet_since > 8)) begin
      @(posedge clk);
      if (cycle > guard) begin
        $error("tb_input_apri: phase %s stuck at job %0d of %0d, beat %0d of %0d", name, job_next,
               jobs.size(), send_next, sends.size());
        errors++;
        break;
      end
    end
    repeat (4) @(posedge clk);
    phase_on = 1'b0;
    check_phase(name);
  endtask

  // Reference: the a-priori stream rules of the interface chapter at packet level. Each
  // taken beat is judged by the job whose input runs in the cycle after the beat was
  // taken, or by the next one when none does; a flush is seen a cycle earlier.
  int ref_dropped;
  int ref_clamped;
  int ref_allowance;

  function automatic void drop_beat(int index);
    if (ref_allowance > 0) begin
      taken[index].cls = CLS_COVERED;
      ref_allowance--;
    end else begin
      taken[index].cls = CLS_DROPPED;
    end
  endfunction

  function automatic void grow_allowance(int beats);
    if (beats > 0) ref_allowance += beats;
    if (ref_allowance > ALLOWANCE_MAX) ref_allowance = ALLOWANCE_MAX;
  endfunction

  function automatic void keep_beat(int job, int index, int own);
    int llrs;
    taken[index].cls = CLS_KEPT;
    kept_beats.push_back(taken[index].data);
    jobs[job].kept_count++;
    llrs = job_res(jobs[job]) * llrs_per_re(jobs[job]) - own * AXIS_LLRS;
    if (llrs > AXIS_LLRS) llrs = AXIS_LLRS;
    for (int byte_index = 0; byte_index < llrs; byte_index++) begin
      if (taken[index].data[8*byte_index+:8] == 8'h80) ref_clamped++;
    end
  endfunction

  function automatic void run_reference();
    int p;
    int current_epoch;
    p = 0;
    current_epoch = 0;
    ref_dropped = 0;
    ref_clamped = 0;
    ref_allowance = 0;
    kept_beats.delete();
    foreach (jobs[j]) begin
      int phase;
      int own;
      int expected;
      int drained;
      longint limit;
      bit keep;
      bit cut_open;
      if (!jobs[j].accepted) continue;

      // Reset: beats of earlier epochs are gone, and so is the allowance
      if (jobs[j].epoch != current_epoch) begin
        current_epoch = jobs[j].epoch;
        ref_allowance = 0;
        while (p < taken.size() && taken[p].epoch < current_epoch) begin
          taken[p].cls = CLS_LOST;
          p++;
        end
      end

      // A failed status write before this job: the held beat is discarded, and the
      // beats offered meanwhile are dropped
      if (j > 0 && jobs[j-1].discard_cycle >= 0 && p < taken.size() && !taken[p].drop_mode &&
          taken[p].cycle < jobs[j-1].discard_cycle) begin
        taken[p].cls = CLS_DISCARDED;
        p++;
      end
      while (p < taken.size() && taken[p].drop_mode) begin
        taken[p].cls = CLS_DISCARDED;
        p++;
      end

      // A rejected iterative job's length still counts toward the allowance
      keep = jobs[j].iterative && !jobs[j].reject;
      expected = jobs[j].iterative ? job_beats(jobs[j]) : 0;
      jobs[j].kept_first = kept_beats.size();
      jobs[j].kept_count = 0;
      case (jobs[j].end_kind)
        END_FLUSH, END_RESET, END_TIMEOUT: limit = jobs[j].end_cycle - 1;
        default: limit = jobs[j].end_cycle;
      endcase
      // A plain job's input ends with its other two packets
      if (!jobs[j].iterative && jobs[j].others_cycle >= 0 && jobs[j].others_cycle - 1 < limit) begin
        limit = jobs[j].others_cycle - 1;
      end
      phase = PH_SEEK;
      own = 0;
      cut_open = 1'b0;

      while (p < taken.size() && taken[p].cycle + 1 <= limit && taken[p].epoch == current_epoch &&
             phase != PH_ENDED && phase != PH_HELD) begin
        taken_s beat;
        logic [SEQ_W-1:0] distance;
        beat = taken[p];
        distance = beat.seq - jobs[j].seq;
        case (phase)
          PH_SEEK: begin
            if (!beat.start) begin
              drop_beat(p);
              p++;
            end else if (distance == 0 && jobs[j].iterative) begin
              ref_allowance = 0;
              jobs[j].ref_started = 1'b1;
              if (jobs[j].reject) begin
                taken[p].cls = CLS_TAKEN;
                own++;
                phase = beat.last ? PH_ENDED : PH_DRAIN;
              end else begin
                keep_beat(j, p, own);
                own++;
                if (own == expected) phase = beat.last ? PH_ENDED : PH_LONG;
                else if (beat.last) begin
                  jobs[j].ref_length = 1'b1;
                  phase = PH_ENDED;
                end else phase = PH_TAKE;
              end
              p++;
            end else if (distance != 0 && distance <= SEQ_WINDOW) begin
              if (jobs[j].iterative) begin
                jobs[j].ref_newer = 1'b1;
                grow_allowance(expected);
                cut_open = 1'b1;
                phase = PH_ENDED;
              end else begin
                phase = PH_HELD;
              end
            end else begin
              ref_dropped++;
              drop_beat(p);
              p++;
              phase = beat.last ? PH_SEEK : PH_STRAY;
            end
          end
          PH_STRAY: begin
            if (beat.start) begin
              phase = PH_SEEK;
            end else begin
              drop_beat(p);
              p++;
              if (beat.last) phase = PH_SEEK;
            end
          end
          PH_TAKE: begin
            if (beat.start) begin
              jobs[j].ref_length = 1'b1;
              grow_allowance(expected - own);
              cut_open = 1'b1;
              phase = PH_ENDED;
            end else begin
              keep_beat(j, p, own);
              own++;
              p++;
              if (own == expected) phase = beat.last ? PH_ENDED : PH_LONG;
              else if (beat.last) begin
                jobs[j].ref_length = 1'b1;
                phase = PH_ENDED;
              end
            end
          end
          PH_LONG: begin
            jobs[j].ref_length = 1'b1;
            if (beat.start) begin
              cut_open = 1'b1;
              phase = PH_ENDED;
            end else begin
              drop_beat(p);
              p++;
              if (beat.last) phase = PH_ENDED;
            end
          end
          PH_DRAIN: begin
            if (beat.start) begin
              grow_allowance(expected - own);
              cut_open = 1'b1;
              phase = PH_ENDED;
            end else begin
              taken[p].cls = CLS_TAKEN;
              own++;
              p++;
              if (beat.last) phase = PH_ENDED;
            end
          end
          default: ;
        endcase
      end

      // How the job's input ended
      jobs[j].ref_ended = (phase == PH_ENDED) || (phase == PH_LONG);
      if (jobs[j].end_kind == END_FRAMING && phase != PH_ENDED) cut_open = 1'b1;
      case (jobs[j].end_kind)
        END_FRAMING, END_TIMEOUT: begin
          if (jobs[j].iterative && (phase == PH_SEEK || phase == PH_STRAY))
            grow_allowance(expected);
          if (phase == PH_TAKE || phase == PH_DRAIN) grow_allowance(expected - own);
          jobs[j].ref_ended = 1'b1;
        end
        END_FLUSH: begin
          cut_open = 1'b0;
          if (jobs[j].iterative && (phase == PH_SEEK || phase == PH_STRAY))
            grow_allowance(expected);
          if (phase == PH_TAKE || phase == PH_STRAY || phase == PH_LONG || phase == PH_DRAIN) begin
            drained = 0;
            while (p < taken.size() && taken[p].epoch == current_epoch) begin
              if (taken[p].start) begin
                if (phase == PH_TAKE || phase == PH_DRAIN) grow_allowance(expected - own - drained);
                break;
              end
              taken[p].cls = CLS_DRAINED;
              drained++;
              p++;
              if (taken[p-1].last) break;
            end
          end
        end
        default: ;
      endcase

      // A start beat taken before an iterative job's packet ended, other than at
      // its TLAST or by a time-out, is still the job's: outside the window it is stale
      if (jobs[j].iterative && cut_open && jobs[j].end_kind != END_TIMEOUT &&
          jobs[j].end_kind != END_RESET && p < taken.size() && taken[p].start &&
          taken[p].epoch == current_epoch &&
          (jobs[j].end_kind != END_FRAMING || phase == PH_ENDED || taken[p].cycle == limit)) begin
        logic [SEQ_W-1:0] distance;
        distance = taken[p].seq - jobs[j].seq;
        if (distance == 0 || distance > SEQ_WINDOW) begin
          ref_dropped++;
          drop_beat(p);
          p++;
        end
      end
    end
  endfunction

  // Expected record of one RE from the job's kept beats, or a filler
  function automatic bit expected_record(int job, int re, output apri_rec_t rec);
    int n;
    int first;
    n = llrs_per_re(jobs[job]);
    rec = '0;
    rec.slot = SLOT_W'(jobs[job].slot);
    if ((re + 1) * n > jobs[job].kept_count * AXIS_LLRS) begin
      rec.missing = 1'b1;
      return jobs[job].ref_ended;
    end
    first = re * n;
    for (int layer = 0; layer < jobs[job].ns; layer++) begin
      for (int bit_index = 0; bit_index < mod_bits(jobs[job].mods[layer]); bit_index++) begin
        int position;
        position = first + bit_index;
        rec.llr[layer][bit_index] =
            convert(kept_beats[jobs[job].kept_first+position/AXIS_LLRS][8*(position%AXIS_LLRS)+:8]);
      end
      first += mod_bits(jobs[job].mods[layer]);
    end
    return 1'b1;
  endfunction

  // The time-out of the interface chapter over the port cycles of one job: a kept or
  // drained beat restarts it, a covered drop holds it, an idle cycle or an uncovered drop
  // with READY high counts. The unit reports each port cycle one cycle later.
  function automatic longint expected_expiry(int job);
    int count;
    longint first;
    count = 0;
    first = jobs[job].accept_cycle - phase_start;
    for (int index = int'(first); index < port_ready.size(); index++) begin
      if (port_taken[index] >= 0) begin
        case (taken[port_taken[index]].cls)
          CLS_KEPT, CLS_TAKEN: count = 0;
          CLS_COVERED: ;
          default: count++;
        endcase
      end else if (port_ready[index] && !port_valid[index]) begin
        count++;
      end
      if (count >= timeout_limit) return phase_start + index + 1;
    end
    return -1;
  endfunction

  task automatic check_phase(string name);
    int checked;
    int fillers;
    int errors_before;
    errors_before = errors;
    run_reference();
    checked = 0;
    fillers = 0;

    foreach (records[index]) begin
      apri_rec_t want;
      int job;
      job = records[index].job;
      if (!expected_record(job, records[index].re, want)) begin
        $error("tb_input_apri: %s job %0d RE %0d offered as %s before its input ended", name, job,
               records[index].re, records[index].rec.missing ? "filler" : "record");
        errors++;
      end else if (records[index].rec !== want) begin
        $error("tb_input_apri: %s job %0d RE %0d record %h, expected %h", name, job,
               records[index].re, records[index].rec, want);
        errors++;
      end
      checked++;
      if (want.missing) fillers++;
    end

    foreach (jobs[j]) begin
      bit keep;
      if (!jobs[j].accepted) begin
        $error("tb_input_apri: %s job %0d never accepted", name, j);
        errors++;
        continue;
      end
      keep = jobs[j].iterative && !jobs[j].reject;
      if (keep && jobs[j].end_kind != END_FLUSH && jobs[j].end_kind != END_RESET &&
          !jobs[j].flushed && jobs[j].records_seen != job_res(
              jobs[j]
          )) begin
        $error("tb_input_apri: %s job %0d took %0d records of %0d", name, j, jobs[j].records_seen,
               job_res(jobs[j]));
        errors++;
      end
      if (jobs[j].end_kind == END_FLUSH || jobs[j].end_kind == END_RESET) continue;
      if (jobs[j].seen_newer != jobs[j].ref_newer || jobs[j].seen_length != jobs[j].ref_length ||
          (jobs[j].iterative && jobs[j].seen_started != jobs[j].ref_started)) begin
        $error("tb_input_apri: %s job %0d framing %0d length %0d started %0d, expected %0d %0d %0d",
               name, j, jobs[j].seen_newer, jobs[j].seen_length, jobs[j].seen_started,
               jobs[j].ref_newer, jobs[j].ref_length, jobs[j].ref_started);
        errors++;
      end
      if (jobs[j].expect_timeout != (jobs[j].end_kind == END_TIMEOUT)) begin
        $error("tb_input_apri: %s job %0d time-out %0d, expected %0d", name, j,
               jobs[j].end_kind == END_TIMEOUT, jobs[j].expect_timeout);
        errors++;
      end
      if (jobs[j].end_kind == END_TIMEOUT && expected_expiry(j) != jobs[j].expire_cycle) begin
        $error("tb_input_apri: %s job %0d timed out at cycle %0d, expected %0d", name, j,
               jobs[j].expire_cycle, expected_expiry(j));
        errors++;
      end
    end

    if (dropped_seen != ref_dropped) begin
      $error("tb_input_apri: %s dropped packets counted %0d, expected %0d", name, dropped_seen,
             ref_dropped);
      errors++;
    end
    if (clamped_seen != ref_clamped) begin
      $error("tb_input_apri: %s clamped bytes counted %0d, expected %0d", name, clamped_seen,
             ref_clamped);
      errors++;
    end
    begin
      int classes  [8];
      int timeouts;
      timeouts = 0;
      foreach (taken[index]) classes[taken[index].cls]++;
      foreach (jobs[j]) if (jobs[j].end_kind == END_TIMEOUT) timeouts++;
      $display(
          "tb_input_apri: %s: %0d jobs, %0d beats taken (%0d kept, %0d dropped, %0d on the allowance, %0d drained, %0d discarded), %0d records (%0d fillers), %0d packets dropped, %0d bytes clamped, %0d time-outs%s",
          name, jobs.size(), taken.size(), classes[CLS_KEPT], classes[CLS_DROPPED],
          classes[CLS_COVERED], classes[CLS_DRAINED], classes[CLS_DISCARDED], checked, fillers,
          ref_dropped, ref_clamped, timeouts, errors == errors_before ? "" : " FAILED");
    end
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    run_q <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    run_q <= 1'b1;
  endtask

  // Phases
  task automatic phase_mix(int pairs_first, int pairs_last, int rounds);
    logic [SEQ_W-1:0] seq;
    seq = SEQ_W'($urandom);
    clear_phase();
    timeout_limit = 1 << 24;
    for (int round = 0; round < rounds; round++) begin
      for (int pairs = pairs_first; pairs <= pairs_last; pairs++) begin
        job_s job;
        int   index;
        int   kind;
        job   = new_job(seq, 1'b1, pairs);
        index = jobs.size();
        kind  = $urandom % 10;
        if ($urandom % 4 == 0) begin
          // A plain job before it, with a stray packet of its own number or a stale one
          job_s plain;
          plain = new_job(seq, 1'b0);
          jobs.push_back(plain);
          if ($urandom % 2) add_packet(seq, 1 + $urandom % 3, index);
          else add_packet(seq - SEQ_W'(1 + $urandom % 100), 1 + $urandom % 3, index);
          seq++;
          index++;
          job.seq = seq;
        end
        jobs.push_back(job);
        // Stale packet ahead of the job's own, older or past the window
        if ($urandom % 5 == 0) begin
          add_packet($urandom % 2 ? seq - SEQ_W'(1 + $urandom % 50) : seq + SEQ_W'(SEQ_WINDOW + 1),
                     1 + $urandom % 3, index);
        end
        case (kind)
          0: add_packet(seq, job_beats(job) - 1 - $urandom % 2, index);  // short at TLAST
          1: add_packet(seq, job_beats(job) + 1 + $urandom % 2, index);  // long
          2: begin
            // Start bit inside: the packet is cut and the start beat is a stale packet's
            add_packet(seq, 1 + $urandom % (job_beats(job) - 1), index, 0, 8, 1'b0);
            add_packet(seq - 16'd1000, 2, index);
          end
          default:
          add_packet(seq, job_beats(job), index, job_res(job) * llrs_per_re(job),
                     8 + $urandom % 20);
        endcase
        seq++;
      end
    end
    play_phase($sformatf("mix n=%0d..%0d", 2 * pairs_first, 2 * pairs_last), 30 + $urandom % 71);
  endtask

  task automatic phase_window();
    logic [SEQ_W-1:0] seq;
    job_s job;
    clear_phase();
    timeout_limit = 1 << 24;
    seq = 16'hFFFC;

    // Plain job with a packet of its own number: dropped and counted
    jobs.push_back(new_job(seq, 1'b0));
    add_packet(seq, 3, 0);
    // Iterative job 5 takes its packet; job 7's packet follows at once (d = 2 during job 5),
    // is held through plain job 6 and taken by job 7
    jobs.push_back(new_job(seq + 16'd1, 1'b1));
    add_packet(seq + 16'd1, job_beats(jobs[1]), 1, 0, 20);
    jobs.push_back(new_job(seq + 16'd2, 1'b0));
    jobs.push_back(new_job(seq + 16'd3, 1'b1));
    add_packet(seq + 16'd3, job_beats(jobs[3]), 1, 0, 20);
    // Iterative job that lost its packet: the next job's packet (d = W) ends it as
    // FRAMING_ERROR with fillers only, and each job in between judges the held beat in turn
    job = new_job(seq + 16'd4, 1'b1);
    jobs.push_back(job);
    for (int between = 1; between < SEQ_WINDOW; between++) begin
      jobs.push_back(new_job(seq + 16'(4 + between), between % 2 == 0));
    end
    jobs.push_back(new_job(seq + 16'(4 + SEQ_WINDOW), 1'b1));
    add_packet(seq + 16'(4 + SEQ_WINDOW), job_beats(jobs[$]), 4);
    // Stale packets: just past the window, and old ones
    jobs.push_back(new_job(seq + 16'(5 + SEQ_WINDOW), 1'b1));
    add_packet(seq + 16'(5 + 2 * SEQ_WINDOW) + 16'd1, 2, jobs.size() - 1);
    add_packet(seq + 16'(5 + SEQ_WINDOW) - 16'd32768, 2, jobs.size() - 1);
    add_packet(seq + 16'(5 + SEQ_WINDOW), job_beats(jobs[$]), jobs.size() - 1);
    // A rejected iterative job drains its packet; a plain job after it drops a stray
    job = new_job(seq + 16'(6 + SEQ_WINDOW), 1'b1);
    job.reject = 1'b1;
    jobs.push_back(job);
    add_packet(job.seq, 5, jobs.size() - 1);
    jobs.push_back(new_job(seq + 16'(7 + SEQ_WINDOW), 1'b0));
    add_packet(seq + 16'(7 + SEQ_WINDOW), 2, jobs.size() - 1);
    // Beats without a start bit while an iterative job waits
    jobs.push_back(new_job(seq + 16'(8 + SEQ_WINDOW), 1'b1));
    sends.push_back(make_send(random_data(5), 1'b0, 1'b0, '0, jobs.size() - 1));
    sends.push_back(make_send(random_data(5), 1'b1, 1'b0, '0, jobs.size() - 1));
    add_packet(seq + 16'(8 + SEQ_WINDOW), job_beats(jobs[$]), jobs.size() - 1);
    // A start beat that comes after a plain job's other packets have ended is the next
    // job's to judge: numbered W + 1 past the plain job, it is held, not dropped
    begin
      int plain;
      int first;
      plain = jobs.size();
      jobs.push_back(new_job(seq + 16'(9 + SEQ_WINDOW), 1'b0));
      jobs[plain].other_delay = 3;
      for (int later = 1; later <= SEQ_WINDOW; later++) begin
        jobs.push_back(new_job(seq + 16'(9 + SEQ_WINDOW + later), 1'b0));
      end
      jobs.push_back(new_job(seq + 16'(10 + 2 * SEQ_WINDOW), 1'b1));
      first = sends.size();
      add_packet(seq + 16'(10 + 2 * SEQ_WINDOW), job_beats(jobs[$]), plain);
      sends[first].gap = 30;
    end
    // A start beat that cuts an iterative job's packet is that job's to judge:
    // numbered W + 1 past it, it is stale, though the next job would hold it
    begin
      int cut;
      cut = jobs.size();
      jobs.push_back(new_job(seq + 16'(11 + 2 * SEQ_WINDOW), 1'b1));
      jobs.push_back(new_job(seq + 16'(12 + 2 * SEQ_WINDOW), 1'b1));
      add_packet(jobs[cut].seq, 2, cut, 0, 8, 1'b0);
      add_packet(jobs[cut].seq + 16'(SEQ_WINDOW + 1), 2, cut);
      add_packet(jobs[cut+1].seq, job_beats(jobs[cut+1]), cut + 1);
    end
    play_phase("window", 70);
  endtask

  task automatic phase_timeout();
    logic [SEQ_W-1:0] seq;
    job_s job;
    int first;
    clear_phase();
    timeout_limit = 100;
    seq = 16'd200;

    // The packet pauses after four beats and four junk beats follow, 21 cycles apart:
    // they count as idle, and the job times out
    job = new_job(seq, 1'b1, 16);
    job.symbols = 1;
    job.prbs = 2;
    job.other_delay = 2;
    job.expect_timeout = 1'b1;
    jobs.push_back(job);
    first = sends.size();
    add_packet(seq, job_beats(job), 0);
    for (int beat = first + 4; beat < sends.size(); beat++) begin
      sends[beat].gate_end = 0;
      sends[beat].gap = 2;
    end
    for (int junk = 0; junk < 4; junk++) begin
      send_s item;
      item = make_send(random_data(0), 1'b0, 1'b0, '0, 0);
      item.gap = 20;
      sends.insert(first + 4 + junk, item);
    end

    // The next job drops the late rest on its allowance: 44 beats three cycles apart
    // would reach the limit if they counted
    job = new_job(seq + 16'd1, 1'b1, 8);
    job.other_delay = 2;
    jobs.push_back(job);
    add_packet(seq + 16'd1, job_beats(job), 1);

    // A job whose packet never comes, with a stale packet sent slowly: the stale
    // beats count as idle
    job = new_job(seq + 16'd2, 1'b1, 4);
    job.other_delay = 2;
    job.expect_timeout = 1'b1;
    jobs.push_back(job);
    first = sends.size();
    add_packet(seq - 16'd9, 3, 2);
    for (int beat = first; beat < sends.size(); beat++) sends[beat].gap = 30;
    // Its whole length is the allowance of the jobs behind: a plain job drops the late
    // packet as stale, on the allowance
    jobs.push_back(new_job(seq + 16'd3, 1'b0));
    first = sends.size();
    add_packet(seq + 16'd2, 6, 3);
    for (int beat = first; beat < sends.size(); beat++) sends[beat].gap = 10;
    job = new_job(seq + 16'd4, 1'b1, 2);
    job.other_delay = 2;
    jobs.push_back(job);
    add_packet(seq + 16'd4, job_beats(job), 4);

    // Another stream's sequence number cuts the job with two beats taken: the rest
    // comes late and is dropped on the next job's allowance
    job = new_job(seq + 16'd5, 1'b1, 3);
    job.cut_kind = CUT_FRAMING;
    first = sends.size();
    job.cut_beats = first + 2;
    jobs.push_back(job);
    add_packet(seq + 16'd5, job_beats(job), 5);
    for (int beat = first + 2; beat < sends.size(); beat++) begin
      sends[beat].gate_end = 5;
      sends[beat].gap = 0;
    end
    job = new_job(seq + 16'd6, 1'b1, 5);
    job.other_delay = 2;
    jobs.push_back(job);
    add_packet(seq + 16'd6, job_beats(job), 6);

    // A packet that stops short of its TLAST times out too
    job = new_job(seq + 16'd7, 1'b1, 9);
    job.other_delay = 2;
    job.expect_timeout = 1'b1;
    jobs.push_back(job);
    first = sends.size();
    add_packet(seq + 16'd7, job_beats(job), 7);
    for (int beat = first + 5; beat < sends.size(); beat++) begin
      sends[beat].gate_end = 7;
      sends[beat].gap = 1;
    end
    jobs.push_back(new_job(seq + 16'd8, 1'b1, 2));
    jobs[$].other_delay = 2;
    add_packet(seq + 16'd8, job_beats(jobs[$]), 8);
    play_phase("time-out", 80);
  endtask

  task automatic phase_lead();
    logic [SEQ_W-1:0] seq;
    job_s job;
    clear_phase();
    timeout_limit = 1 << 24;
    seq = 16'd7000;
    // 14 symbols of two PRBs at n = 16: 336 REs, one beat each, far past 516 beats
    job = new_job(seq, 1'b1, 8);
    job.symbols = 14;
    job.prbs = 4;
    jobs.push_back(job);
    add_packet(seq, job_beats(job), 0);
    foreach (sends[index]) sends[index].gap = 0;
    lead_kept_taken = 0;
    lead_used = 0;
    lead_records = 0;
    lead_full_seen = 0;
    lead_checks = 0;
    lead_check_on = 1'b1;
    // The rotation waits until the block is full, then takes records slowly
    fork
      begin
        ready_percent = 0;
        phase_on = 1'b1;
        repeat (1200) @(posedge clk);
        ready_percent = 3;
        repeat (3000) @(posedge clk);
        ready_percent = 60;
      end
    join_none
    play_phase("lead", 0);
    lead_check_on = 1'b0;
    if (lead_full_seen == 0 || lead_checks == 0) begin
      $error("tb_input_apri: lead phase never held %0d beats", BEATS_HELD);
      errors++;
    end
    $display("tb_input_apri: lead: %0d cycles with a beat offered, %0d of them with %0d held",
             lead_checks, lead_full_seen, BEATS_HELD);
  endtask

  task automatic phase_flush();
    logic [SEQ_W-1:0] seq;
    job_s job;
    int first;
    clear_phase();
    timeout_limit = 1 << 24;
    seq = 16'd31000;
    // Flush with the packet started: the rest is drained to TLAST during the flush
    job = new_job(seq, 1'b1, 6);
    job.cut_kind = CUT_FLUSH;
    job.cut_beats = 3;
    jobs.push_back(job);
    first = sends.size();
    add_packet(seq, job_beats(job), 0);
    for (int beat = first + 3; beat < sends.size(); beat++) sends[beat].gate_end = 0;
    // Flush with the next job's first beat held by a plain job: the packet is left
    // and dropped as stale later
    jobs.push_back(new_job(seq + 16'd1, 1'b0));
    jobs[$].cut_kind  = CUT_FLUSH;
    jobs[$].cut_beats = sends.size() + 1;
    add_packet(seq + 16'd2, 4, 1);
    // Restart with new numbers
    jobs.push_back(new_job(seq + 16'd10, 1'b1, 7));
    add_packet(seq + 16'd10, job_beats(jobs[$]), 2);
    // Flush while a stray packet is being dropped: it goes on being dropped
    jobs.push_back(new_job(seq + 16'd11, 1'b0));
    jobs[$].cut_kind = CUT_FLUSH;
    jobs[$].cut_beats = sends.size() + 2;
    first = sends.size();
    add_packet(seq + 16'd11, 5, 3);
    for (int beat = first + 2; beat < sends.size(); beat++) sends[beat].gate_end = 3;
    jobs.push_back(new_job(seq + 16'd12, 1'b1, 1));
    add_packet(seq + 16'd12, job_beats(jobs[$]), 4);
    play_phase("flush", 60);
  endtask

  task automatic phase_discard();
    logic [SEQ_W-1:0] seq;
    job_s job;
    clear_phase();
    timeout_limit = 1 << 24;
    seq = 16'd500;
    // Job 10 completes; job 11's first beat is held when the status write fails, then
    // the rest of its packet and a stray are dropped uncounted until ENABLE
    job = new_job(seq, 1'b1, 5);
    job.discard_cycles = 40;
    jobs.push_back(job);
    add_packet(seq, job_beats(job), 0);
    add_packet(seq + 16'd1, 1, 0);
    sends[$].last = 1'b0;
    sends[$].gap  = 0;
    add_packet(seq + 16'd1, 3, 0);
    for (int beat = sends.size() - 3; beat < sends.size(); beat++) begin
      sends[beat].start = 1'b0;
      sends[beat].drop_window = 1'b1;
    end
    // The host sends job 11 again and on
    jobs.push_back(new_job(seq + 16'd1, 1'b1, 9));
    add_packet(seq + 16'd1, job_beats(jobs[$]), 1);
    play_phase("failed status write", 70);
  endtask

  task automatic phase_reset();
    logic [SEQ_W-1:0] seq;
    job_s job;
    int first;
    clear_phase();
    timeout_limit = 1 << 24;
    seq = 16'd900;
    job = new_job(seq, 1'b1, 10);
    jobs.push_back(job);
    first = sends.size();
    add_packet(seq, job_beats(job), 0);
    play_phase("before reset", 50);
    // Reset in mid-packet, with records waiting in the FIFO
    clear_phase();
    job = new_job(seq + 16'd1, 1'b1, 16);
    job.symbols = 2;
    job.prbs = 3;
    jobs.push_back(job);
    add_packet(seq + 16'd1, job_beats(job), 0);
    ready_percent = 0;
    phase_on = 1'b1;
    wait (taken.size() >= 20);
    @(posedge clk);
    jobs[0].end_kind = END_RESET;
    jobs[0].end_cycle = cycle;
    phase_on = 1'b0;
    do_reset_mid();
  endtask

  // The peers are reset with the block; a beat is offered in the first cycle after reset
  task automatic do_reset_mid();
    logic [SEQ_W-1:0] seq;
    job_s job;
    rst_n <= 1'b0;
    run_q <= 1'b0;
    active_q <= 1'b0;
    may_end_q <= 1'b0;
    others_ended_q <= 1'b0;
    offer_q <= 1'b0;
    flush_q <= 1'b0;
    s_axis_apri_tvalid <= 1'b0;
    @(posedge clk);
    clear_phase();
    seq = 16'd950;
    job = new_job(seq, 1'b1, 12);
    jobs.push_back(job);
    add_packet(seq, job_beats(job), -1);
    sends[0].gap = 0;
    @(posedge clk);
    rst_n <= 1'b1;
    s_axis_apri_tvalid <= 1'b1;
    s_axis_apri_tdata <= sends[0].data;
    s_axis_apri_tkeep <= sends[0].keep;
    s_axis_apri_tlast <= sends[0].last;
    s_axis_apri_tuser <= {sends[0].seq, sends[0].start};
    @(posedge clk);
    run_q <= 1'b1;
    play_phase("beat in the first cycle after reset", 60);
  endtask

  // Framing corners that the random phases seldom reach
  task automatic phase_edges();
    logic [SEQ_W-1:0] seq;
    job_s job;
    int first;
    clear_phase();
    timeout_limit = 1 << 24;
    seq = 16'd40000;

    // One-beat packets, for a rejected iterative job and for one that expects more
    job = new_job(seq, 1'b1);
    job.reject = 1'b1;
    jobs.push_back(job);
    add_packet(seq, 1, 0);
    jobs.push_back(new_job(seq + 16'd1, 1'b1));
    add_packet(seq + 16'd1, 1, 1);

    // A stale packet without TLAST, cut by the job's own start beat
    jobs.push_back(new_job(seq + 16'd2, 1'b1));
    add_packet(seq - 16'd300, 3, 2, 0, 8, 1'b0);
    add_packet(seq + 16'd2, job_beats(jobs[$]), 2);

    // A long packet without TLAST, whose extra beats the next job's start beat cuts
    jobs.push_back(new_job(seq + 16'd3, 1'b1));
    jobs.push_back(new_job(seq + 16'd4, 1'b1));
    add_packet(seq + 16'd3, job_beats(jobs[3]) + 2, 3, 0, 8, 1'b0);
    add_packet(seq + 16'd4, job_beats(jobs[4]), 3);
    play_phase("edges", 70);

    // Flush with the packet started and no TLAST: the drain ends at the next job's start
    // beat, which that job takes after the flush
    clear_phase();
    timeout_limit = 1 << 24;
    job = new_job(seq + 16'd10, 1'b1, 6);
    job.cut_kind = CUT_FLUSH;
    job.cut_beats = 3;
    jobs.push_back(job);
    first = sends.size();
    add_packet(seq + 16'd10, job_beats(job), 0, 0, 8, 1'b0);
    jobs.push_back(new_job(seq + 16'd11, 1'b1));
    add_packet(seq + 16'd11, job_beats(jobs[$]), 0);
    for (int beat = first + 3; beat < sends.size(); beat++) sends[beat].gate_end = 0;
    play_phase("drain cut by a start beat", 60);

    // With the rotation stopped, a job of 515 beats (7 symbols of 7 PRBs at n = 14) fills
    // the FIFO and the unpacker's window, so the next job's own start beat waits for room
    clear_phase();
    timeout_limit = 1 << 24;
    job = new_job(seq + 16'd20, 1'b1, 7);
    job.symbols = 7;
    job.prbs = 7;
    jobs.push_back(job);
    add_packet(seq + 16'd20, job_beats(job), 0);
    jobs.push_back(new_job(seq + 16'd21, 1'b1));
    add_packet(seq + 16'd21, job_beats(jobs[$]), 1);
    foreach (sends[index]) sends[index].gap = 0;
    fork
      begin
        int wait_cycles;
        ready_percent = 0;
        phase_on = 1'b1;
        wait_cycles = 0;
        do begin
          @(posedge clk);
          wait_cycles++;
        end while (!(s_axis_apri_tvalid && s_axis_apri_tready && s_axis_apri_tuser[0] &&
                     s_axis_apri_tuser[SEQ_W:1] == seq + 16'd21) && wait_cycles < 5000);
        repeat (4) @(posedge clk);
        if (dut.fifo_level != APRI_FIFO_DEPTH || !active_q || job_now != 1) begin
          $error("tb_input_apri: start beat of the second job not held at a full FIFO (%0d beats)",
                 dut.fifo_level);
          errors++;
        end
        ready_percent = 60;
      end
    join_none
    play_phase("start beat at a full FIFO", 0);
  endtask

  initial begin
    int seed;
    string listed[$];
    string missed[$];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    phase_on = 1'b0;
    rst_n = 1'b0;
    run_q = 1'b0;
    active_q = 1'b0;
    may_end_q = 1'b0;
    others_ended_q = 1'b0;
    offer_slot_q = '0;
    offer_q = 1'b0;
    flush_q = 1'b0;
    abandon_framing_q = 1'b0;
    abandon_timeout_q = 1'b0;
    discard_q = 1'b0;
    rot_inbuf_apri_ready = 1'b0;
    s_axis_apri_tvalid = 1'b0;
    s_axis_apri_tdata = '0;
    s_axis_apri_tkeep = '0;
    s_axis_apri_tlast = 1'b0;
    s_axis_apri_tuser = '0;
    jp_cfg = '0;
    jp_apri_cfg = '0;
    repeat (3) @(posedge clk);
    do_reset();

    phase_mix(1, 16, 3);
    phase_mix(12, 16, 4);
    phase_mix(1, 4, 6);
    phase_window();
    phase_timeout();
    phase_lead();
    phase_flush();
    phase_discard();
    phase_reset();
    phase_mix(1, 16, 2);
    phase_edges();

    listed = '{
        "apri_straddle",
        "apri_filler",
        "apri_clamped",
        "apri_stray_dropped",
        "apri_held_next",
        "apri_lead_full"
    };
    dsd_cover_pkg::report(listed, missed);
    foreach (missed[index]) begin
      $error("tb_input_apri: cover point %s never hit", missed[index]);
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "tb_input_apri: %0d errors", errors);
    end
    $finish;
  end

endmodule
