// Jobs, stimulus and expectations for the top-level testbench
package tb_top_pkg;
  import dsd_pkg::*;

  localparam int RES_PER_PRB = 12;
  localparam int CHAN_BEATS_NR4 = 1 + MATRICES_PER_PRB * 4;
  localparam int CHAN_BEATS_NR8 = 1 + MATRICES_PER_PRB * 8;

  // One stream beat as the sources send it
  typedef struct {
    logic [AXIS_W-1:0] data;
    logic last;
    logic [RX_TUSER_W-1:0] user;
    int delay;
    logic [AXIS_BYTES-1:0] keep;
  } beat_t;

  // xorshift64* so that both simulators draw the same numbers
  class tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'h1;
      void'(next32());
    endfunction

    function int unsigned next32();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return 32'((state * 64'h2545_F491_4F6C_DD1D) >> 32);
    endfunction

    // Inclusive range
    function int range(int low, int high);
      int unsigned span;
      span = int'(high - low + 1);
      return low + int'(next32() % span);
    endfunction

    function bit chance(int percent);
      return (next32() % 100) < percent;
    endfunction

    function real uniform();
      return (real'(next32()) + 0.5) / 4294967296.0;
    endfunction

    function real gauss();
      real u1;
      real u2;
      u1 = uniform();
      u2 = uniform();
      return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
    endfunction
  endclass

  function automatic int bits_of(int mod);
    return 2 * (mod + 1);
  endfunction

  function automatic int side_of(int mod);
    return 2 << mod;
  endfunction

  // Axis value of the TS 38.211 label bits g0 (sign) to g(n-1) of one axis
  function automatic int axis_value(int n, int unsigned g);
    int m;
    int sign;
    m = 1;
    for (int i = n - 1; i >= 1; i--) begin
      m = (1 << (n - i)) - (1 - 2 * int'((g >> i) & 1)) * m;
    end
    if (n == 1) m = 1;
    sign = 1 - 2 * int'(g & 1);
    return sign * m;
  endfunction

  // Highest-order modulation of a candidate set
  function automatic int finest_of(int cand_set);
    for (int m = 3; m >= 0; m--) if ((cand_set >> m) & 1) return m;
    return 0;
  endfunction

  function automatic int lowest_of(int cand_set);
    for (int m = 0; m < 4; m++) if ((cand_set >> m) & 1) return m;
    return 0;
  endfunction

  function automatic int set_size(int cand_set);
    int count;
    count = 0;
    for (int m = 0; m < 4; m++) count += (cand_set >> m) & 1;
    return count;
  endfunction

  // Mean energy of the odd-integer grid of a modulation
  function automatic real mod_energy(int mod);
    int side;
    side = side_of(mod);
    return 2.0 * (real'(side * side) - 1.0) / 3.0;
  endfunction

  function automatic logic signed [15:0] quantise(real value);
    real rounded;
    rounded = (value >= 0.0) ? value + 0.5 : value - 0.5;
    if (rounded > 32767.0) return 16'sd32767;
    if (rounded < -32768.0) return -16'sd32768;
    return 16'($rtoi(rounded));
  endfunction

  function automatic logic [31:0] cplx_word(real re, real im);
    return {quantise(im), quantise(re)};
  endfunction

  typedef enum int {
    CHECK_EXACT,
    CHECK_ABORT
  } check_e;

  // One classification group as the model decides it
  typedef struct {
    int first_re;
    int res;
    int size;
    int voters;
    int abstains;
    int votes[NI_MAX][4];
    int decision[NI_MAX];
    int resumes;
    int reruns;
  } cls_group_t;

  // One job: descriptor fields, input packets and what the block must return
  class tb_job;
    // descriptor
    int seq;
    int nt;
    int ns;
    int ni;
    int order;
    int mod[MAX_LAYERS];
    int cand;
    int sym_first;
    int sym_count;
    int prb_first;
    int prb_count;
    int t1;
    int b[MAX_LAYERS];
    int llr_scale;
    int lmax;
    int vote_n;
    int vbias;
    int group_prbs;
    bit apri;
    int apri_scale;
    logic [31:0] desc_words[16];

    // Receive antennas of the data the front end produced (4 or 8). The
    // descriptor's NR code and each stream's sender NR follow it unless set
    // apart (not negative) for a mismatch or an invalid code.
    int nr;
    int nr_code;
    int chan_nr;
    int rx_nr;

    // modulation each layer is sent with (-1: its MOD entry), and per RE
    // when re_mod holds one entry per RE (layer l in bits 2l+1:2l)
    int tx_mod[MAX_LAYERS];
    logic [7:0] re_mod[];

    // channel and samples as the front end produced them
    logic [31:0] sigma2[];
    bit sat[];
    logic [AXIS_W-1:0] h_beat[];
    logic [AXIS_W-1:0] y_beat[];
    logic [31:0] tx_bits[];

    // a-priori bytes of an iterative job, in the order of its LLR packet
    logic [7:0] apri_byte[];

    // packets as sent, after faults
    beat_t chan_pkt[$];
    beat_t rx_pkt[$];
    beat_t apri_pkt[$];

    // expectations
    bit reject;
    bit has_packet;
    int exp_code;
    check_e check_mode;
    bit erase_missing[];
    bit erase_optional[];
    bit model_erase[];
    logic [7:0] model_llr[];
    bit model_valid;

    // interference mode as the model runs it
    cls_group_t model_groups[$];
    int model_visits[];
    bit model_rerun[];
    bit model_resume[];
    int model_dropped_levels;

    // ring bookkeeping and results
    int ring_index;
    bit expect_status;
    int expect_failed_writes;
    int packet_count;
    int alt_code;
    bit checked;
    int failed_writes;
    int got_code;
    int got_output_res;
    int got_erased_res;
    bit got_status;
    longint status_cycle;

    function new(int seq_value);
      seq = seq_value;
      nt = 4;
      ns = 4;
      ni = 0;
      order = 0;
      foreach (mod[l]) mod[l] = 1;
      cand = 0;
      sym_first = 0;
      sym_count = 1;
      prb_first = 0;
      prb_count = 1;
      t1 = 20;
      foreach (b[l]) b[l] = 4;
      llr_scale = 16;
      lmax = 64 * 64;
      vote_n = 0;
      vbias = 0;
      group_prbs = 0;
      apri = 0;
      apri_scale = 64;
      nr = 4;
      nr_code = -1;
      chan_nr = -1;
      rx_nr = -1;
      foreach (tx_mod[l]) tx_mod[l] = -1;
      reject = 0;
      has_packet = 1;
      exp_code = STATUS_OK;
      check_mode = CHECK_EXACT;
      model_valid = 0;
      got_status = 0;
      expect_status = 1;
      expect_failed_writes = 0;
      packet_count = 1;
      alt_code = STATUS_ABORTED;
      checked = 0;
      failed_writes = 0;
      got_output_res = 0;
      got_erased_res = 0;
      got_code = -1;
    endfunction

    function int num_res();
      return sym_count * prb_count * RES_PER_PRB;
    endfunction

    function int num_prbs();
      return sym_count * prb_count;
    endfunction

    function int desc_nr_code();
      return (nr_code >= 0) ? nr_code : (nr == 8) ? int'(NR_CODE_8) : int'(NR_CODE_4);
    endfunction

    // NR that the block counts the job's beats in: eight for every code but 0
    function int job_nr();
      return (desc_nr_code() == int'(NR_CODE_4)) ? 4 : 8;
    endfunction

    function int chan_send_nr();
      return (chan_nr > 0) ? chan_nr : nr;
    endfunction

    function int rx_send_nr();
      return (rx_nr > 0) ? rx_nr : nr;
    endfunction

    // A valid code whose NR one stream's start beat contradicts
    function bit nr_mismatch();
      if (desc_nr_code() > int'(NR_CODE_8)) return 0;
      return chan_send_nr() != job_nr() || rx_send_nr() != job_nr();
    endfunction

    function int chan_beats_per_prb();
      return 1 + MATRICES_PER_PRB * chan_send_nr();
    endfunction

    function int rx_beats_per_re();
      return rx_send_nr() / RX_PER_BEAT;
    endfunction

    // Beats of the data arrays per channel group row and per RE
    function int y_beats_per_re();
      return nr / RX_PER_BEAT;
    endfunction

    // Antenna r of RE re, and row r of group g's channel matrix
    function logic [31:0] y_word(int re, int r);
      return y_beat[re*y_beats_per_re()+r/RX_PER_BEAT][32*(r%RX_PER_BEAT)+:32];
    endfunction

    function logic [AXIS_W-1:0] h_row(int g, int r);
      return h_beat[g*nr+r];
    endfunction

    // Layers sent in the LLR packet: the desired ones in interference mode
    function int out_layers();
      return (ni > 0) ? ns : nt;
    endfunction

    function int llrs_per_re();
      int count;
      count = 0;
      for (int l = 0; l < out_layers(); l++) count += bits_of(mod[l]);
      return count;
    endfunction

    // Counter levels are i = NI + 1 to NT from the root
    function int t2();
      int sum;
      sum = 0;
      for (int i = ni + 1; i <= nt; i++) sum += b[i-1] * (nt + 1 - i);
      return sum;
    endfunction

    function int symbol_mod(int re, int l);
      if (re_mod.size() == num_res()) return int'(re_mod[re][2*l+:2]);
      if (tx_mod[l] >= 0) return tx_mod[l];
      return mod[l];
    endfunction

    function void encode();
      foreach (desc_words[w]) desc_words[w] = '0;
      desc_words[0][15:0] = 16'(seq);
      desc_words[0][16]   = apri;
      desc_words[1][2:0]  = 3'(nt);
      desc_words[1][6:4]  = 3'(ns);
      desc_words[1][9:8]  = 2'(ni);
      desc_words[1][11:10] = NR_CODE_W'(desc_nr_code());
      desc_words[1][12]   = order[0];
      for (int l = 0; l < MAX_LAYERS; l++) desc_words[1][16+2*l+:2] = 2'(mod[l]);
      desc_words[1][31:24] = 8'(cand);
      desc_words[2][3:0]   = 4'(sym_first);
      desc_words[2][7:4]   = 4'(sym_count);
      desc_words[2][16:8]  = 9'(prb_first);
      desc_words[2][25:17] = 9'(prb_count);
      desc_words[3][7:0]   = 8'(t1);
      for (int l = 0; l < MAX_LAYERS; l++) desc_words[3][8+4*l+:4] = 4'(b[l]);
      desc_words[3][31:24] = 8'(llr_scale);
      desc_words[4][15:0]  = 16'(lmax);
      desc_words[4][23:16] = 8'(vote_n);
      desc_words[4][31:24] = 8'(vbias);
      desc_words[5][8:0]   = 9'(group_prbs);
      desc_words[5][23:16] = 8'(apri_scale);
    endfunction

    // Field checks of the interface chapter, written out independently
    function bit fields_bad();
      if (nt < 1 || nt > 4) return 1;
      if (ns < 1 || ns > nt) return 1;
      if (ni > 2 || ns + ni != nt) return 1;
      if (desc_nr_code() > int'(NR_CODE_8)) return 1;
      for (int i = 0; i < ni; i++) if (set_size(cand >> (4 * i)) < 2) return 1;
      if (ni > 0 && (vote_n < 1 || vote_n > 64)) return 1;
      if (ni > 0 && (group_prbs < 1 || group_prbs > 273)) return 1;
      if (ni > 0 && t1 + t2() < 2 * nt) return 1;
      if (sym_first > 13 || sym_count < 1 || sym_count > 14) return 1;
      if (sym_first + sym_count > 14) return 1;
      if (prb_first > 272 || prb_count < 1 || prb_count > 273) return 1;
      if (prb_first + prb_count > 273) return 1;
      if (t1 < nt || t1 > 255) return 1;
      for (int l = ni; l < nt; l++) if (b[l] < 1 || b[l] > 8) return 1;
      if (llr_scale == 0 || lmax == 0) return 1;
      if (apri && apri_scale == 0) return 1;
      return 0;
    endfunction

    function void alloc();
      int groups;
      groups = num_prbs() * GROUPS_PER_PRB;
      sigma2 = new[num_prbs()];
      sat = new[num_prbs()];
      h_beat = new[groups * nr];
      y_beat = new[num_res() * y_beats_per_re()];
      tx_bits = new[num_res()];
      erase_missing = new[num_res()];
      erase_optional = new[num_res()];
      foreach (sat[p]) sat[p] = 0;
      foreach (erase_missing[r]) erase_missing[r] = 0;
      foreach (erase_optional[r]) erase_optional[r] = 0;
    endfunction

    // Rayleigh channel over nr antennas, random symbols and noise. Column l
    // has amplitude col_amp[l] in input LSBs per unit-power symbol, snr_db is
    // per receive antenna, and an extra undeclared layer of power interf_db
    // relative to one layer can be added to y only.
    function void generate_random(tb_rng rng, real snr_db, real col_amp[MAX_LAYERS], real corr,
                                  real interf_db = -200.0);
      real h_re[MAX_RX][MAX_LAYERS];
      real h_im[MAX_RX][MAX_LAYERS];
      real signal_power;
      real noise_var;
      real interf_amp;
      real i_re[MAX_RX];
      real i_im[MAX_RX];
      int groups;
      alloc();
      groups = num_prbs() * GROUPS_PER_PRB;
      signal_power = 0.0;
      for (int l = 0; l < nt; l++) signal_power += col_amp[l] * col_amp[l];
      noise_var  = signal_power / (10.0 ** (snr_db / 10.0));
      interf_amp = col_amp[0] * (10.0 ** (interf_db / 20.0));
      for (int p = 0; p < num_prbs(); p++) begin
        real n2;
        n2 = noise_var + 0.5;
        sigma2[p] = (n2 > 4.0e9) ? 32'hFFFF_FFFF : 32'($rtoi(n2));
        if (sigma2[p] == 0) sigma2[p] = 1;
      end
      for (int g = 0; g < groups; g++) begin
        // correlated across receive antennas by a first-order recursion
        for (int l = 0; l < MAX_LAYERS; l++) begin
          real prev_re;
          real prev_im;
          for (int r = 0; r < nr; r++) begin
            real g_re;
            real g_im;
            g_re = rng.gauss() * 0.7071067811865476;
            g_im = rng.gauss() * 0.7071067811865476;
            if (r > 0) begin
              g_re = corr * prev_re + $sqrt(1.0 - corr * corr) * g_re;
              g_im = corr * prev_im + $sqrt(1.0 - corr * corr) * g_im;
            end
            prev_re = g_re;
            prev_im = g_im;
            h_re[r][l] = (l < nt) ? g_re * col_amp[l] : 0.0;
            h_im[r][l] = (l < nt) ? g_im * col_amp[l] : 0.0;
          end
        end
        for (int r = 0; r < nr; r++) begin
          logic [AXIS_W-1:0] beat;
          beat = '0;
          for (int l = 0; l < MAX_LAYERS; l++) begin
            beat[32*l+:32] = cplx_word(h_re[r][l], h_im[r][l]);
            h_re[r][l] = real'($signed(beat[32*l+:16]));
            h_im[r][l] = real'($signed(beat[32*l+16+:16]));
          end
          h_beat[g*nr+r] = beat;
        end
        for (int s = 0; s < GROUP_RES; s++) begin
          int re;
          real x_re[MAX_LAYERS];
          real x_im[MAX_LAYERS];
          logic [31:0] bits;
          logic [AXIS_W-1:0] beat;
          re   = g * GROUP_RES + s;
          bits = '0;
          for (int l = 0; l < nt; l++) begin
            int n;
            int unsigned label;
            int unsigned g_i;
            int unsigned g_q;
            int m;
            real scale;
            m = symbol_mod(re, l);
            n = m + 1;
            label = rng.next32() & ((1 << bits_of(m)) - 1);
            bits[8*l+:8] = 8'(label);
            g_i = 0;
            g_q = 0;
            for (int i = 0; i < n; i++) begin
              g_i |= ((label >> (2 * i)) & 1) << i;
              g_q |= ((label >> (2 * i + 1)) & 1) << i;
            end
            scale   = 1.0 / $sqrt(mod_energy(m));
            x_re[l] = real'(axis_value(n, g_i)) * scale;
            x_im[l] = real'(axis_value(n, g_q)) * scale;
          end
          tx_bits[re] = bits;
          for (int r = 0; r < nr; r++) begin
            i_re[r] = rng.gauss() * 0.7071067811865476 * interf_amp;
            i_im[r] = rng.gauss() * 0.7071067811865476 * interf_amp;
          end
          beat = '0;
          for (int r = 0; r < nr; r++) begin
            real acc_re;
            real acc_im;
            real ns_amp;
            ns_amp = $sqrt(noise_var / 2.0);
            acc_re = rng.gauss() * ns_amp + i_re[r];
            acc_im = rng.gauss() * ns_amp + i_im[r];
            for (int l = 0; l < nt; l++) begin
              acc_re += h_re[r][l] * x_re[l] - h_im[r][l] * x_im[l];
              acc_im += h_re[r][l] * x_im[l] + h_im[r][l] * x_re[l];
            end
            beat[32*(r%RX_PER_BEAT)+:32] = cplx_word(acc_re, acc_im);
            if (r % RX_PER_BEAT == RX_PER_BEAT - 1) begin
              y_beat[re*y_beats_per_re()+r/RX_PER_BEAT] = beat;
              beat = '0;
            end
          end
        end
      end
    endfunction

    // Channel packet: per PRB one header and three matrices of one beat per
    // antenna. A sender at another NR than the data repeats or leaves out rows.
    function void build_chan_packet();
      int send_nr;
      send_nr = chan_send_nr();
      chan_pkt.delete();
      for (int p = 0; p < num_prbs(); p++) begin
        beat_t hb;
        hb.data = '0;
        hb.data[31:0] = sigma2[p];
        hb.data[32] = sat[p];
        hb.data[CHAN_HEADER_NR_BIT] = (send_nr == 8);
        hb.data[63:48] = 16'(seq);
        hb.last = 0;
        hb.user = '0;
        hb.user[1] = 1'b1;
        hb.user[0] = (p == 0);
        hb.delay = 0;
        chan_pkt.push_back(hb);
        for (int m = 0; m < GROUPS_PER_PRB * send_nr; m++) begin
          beat_t mb;
          mb.data  = h_row(p * GROUPS_PER_PRB + m / send_nr, (m % send_nr) % nr);
          mb.last  = 0;
          mb.user  = '0;
          mb.delay = 0;
          chan_pkt.push_back(mb);
        end
      end
      chan_pkt[chan_pkt.size()-1].last = 1;
    endfunction

    // Sample packet: NR/4 beats per RE, antennas 0 to 3 first
    function void build_rx_packet();
      int per_re;
      per_re = rx_beats_per_re();
      rx_pkt.delete();
      for (int r = 0; r < num_res(); r++) begin
        for (int b = 0; b < per_re; b++) begin
          beat_t yb;
          yb.data = y_beat[r*y_beats_per_re()+b%y_beats_per_re()];
          yb.last = (r == num_res() - 1) && (b == per_re - 1);
          yb.user = '0;
          if (r == 0 && b == 0) begin
            yb.user[0] = 1'b1;
            yb.user[16:1] = 16'(seq);
            yb.user[RX_TUSER_NR_BIT] = (rx_send_nr() == 8);
          end
          yb.delay = 0;
          rx_pkt.push_back(yb);
        end
      end
    endfunction

    // First sample beat of RE re in the packet as built
    function int rx_beat_of(int re);
      return re * rx_beats_per_re();
    endfunction

    // First channel beat of PRB unit p in the packet as built
    function int chan_beat_of(int p);
      return p * chan_beats_per_prb();
    endfunction

    function void build_packets();
      build_chan_packet();
      build_rx_packet();
      if (apri) build_apri_packet();
    endfunction

    function int apri_llrs();
      return num_res() * llrs_per_re();
    endfunction

    function int apri_beats();
      return (apri_llrs() + AXIS_BYTES - 1) / AXIS_BYTES;
    endfunction

    // Sixteen bytes a beat, TKEEP marking the last beat's bytes as on the LLR stream
    function void build_apri_packet();
      int count;
      count = apri_llrs();
      apri_pkt.delete();
      for (int b = 0; b < apri_beats(); b++) begin
        beat_t ab;
        int kept;
        ab.data = '0;
        kept = 0;
        for (int i = 0; i < AXIS_BYTES && b * AXIS_BYTES + i < count; i++) begin
          ab.data[8*i+:8] = apri_byte[b*AXIS_BYTES+i];
          kept++;
        end
        ab.keep = (kept == AXIS_BYTES) ? '1 : AXIS_BYTES'((1 << kept) - 1);
        ab.last = (b == apri_beats() - 1);
        ab.user = '0;
        if (b == 0) begin
          ab.user[0] = 1'b1;
          ab.user[16:1] = 16'(seq);
        end
        ab.delay = 0;
        apri_pkt.push_back(ab);
      end
    endfunction

    // Consistent Gaussian priors: L_A = mean towards the sent bit plus noise of
    // variance 2·mean, in LLR units, and one byte per APRI_SCALE step
    function void make_apri_gauss(tb_rng rng, real mean);
      int pos;
      apri_byte = new[apri_llrs()];
      pos = 0;
      for (int re = 0; re < num_res(); re++) begin
        for (int l = 0; l < out_layers(); l++) begin
          for (int q = 0; q < bits_of(mod[l]); q++) begin
            real value;
            real steps;
            int byte_value;
            value = (tx_bits[re][8*l+q] ? -mean : mean) + rng.gauss() * $sqrt(2.0 * mean);
            steps = value * 64.0 / real'(apri_scale);
            byte_value = $rtoi((steps >= 0.0) ? steps + 0.5 : steps - 0.5);
            if (byte_value > 127) byte_value = 127;
            if (byte_value < -128) byte_value = -128;
            apri_byte[pos] = 8'(byte_value);
            pos++;
          end
        end
      end
    endfunction

    // Uniform bytes from -128 to 127, a share of them zero
    function void make_apri_random(tb_rng rng, int zero_percent = 20);
      apri_byte = new[apri_llrs()];
      foreach (apri_byte[i]) apri_byte[i] = rng.chance(zero_percent) ? 8'h00 : 8'(rng.next32());
    endfunction

    function void make_apri_zero();
      apri_byte = new[apri_llrs()];
      foreach (apri_byte[i]) apri_byte[i] = 8'h00;
    endfunction

    // REs whose a-priori LLRs are not all within the first `llrs` are erased one by one
    function void mark_apri_missing_from(int llrs);
      int count;
      count = llrs_per_re();
      for (int r = 0; r < num_res(); r++) if ((r + 1) * count > llrs) erase_missing[r] = 1;
    endfunction

    // Erasure reasons the testbench knows from its own stimulus. An RE that
    // arrived in a group with missing REs may be erased with its group,
    // because a received-sample record carries no erasure bit of its own.
    function void mark_missing_from(int first_re);
      for (int r = first_re; r < num_res(); r++) erase_missing[r] = 1;
      for (int r = first_re - first_re % GROUP_RES; r < first_re; r++) erase_optional[r] = 1;
    endfunction
  endclass

endpackage
