// Expected LLRs of a job, composed from the reference model's units
package tb_top_expect_pkg;
  import dsd_pkg::*;
  import dsd_model_pkg::*;
  import tb_top_pkg::*;

  // Disagreements of the model's vote rule and S1 with the testbench's own
  int intf_model_faults = 0;

  typedef struct {
    qr_out_t qr_out;
    logic [4*32-1:0] ybar;
    bit erased;
  } intf_re_t;

  // The expectations are static methods so that Verilator builds each of them
  // once instead of inlining it at every call
  class tb_expect;
    static function automatic bit model_ready();
      return dsd_model_layout_ok();
    endfunction

    static function automatic job_cfg_t job_config(tb_job job);
      job_cfg_t cfg;
      cfg = '0;
      cfg.reject = 1'b0;
      cfg.seq = SEQ_W'(job.seq);
      cfg.nt = 3'(job.nt);
      cfg.ns = 3'(job.ns);
      cfg.ni = 2'(job.ni);
      cfg.order_modified = job.order[0];
      cfg.nr8 = job.job_nr() == 8;
      for (int l = 0; l < MAX_LAYERS; l++) cfg.mod[l] = mod_e'(job.mod[l]);
      cfg.cand = 8'(job.cand);
      cfg.sym_first = SYM_W'(job.sym_first);
      cfg.sym_count = SYM_W'(job.sym_count);
      cfg.prb_first = PRB_W'(job.prb_first);
      cfg.prb_count = PRB_W'(job.prb_count);
      cfg.t1 = T1_W'(job.t1);
      for (int l = 0; l < MAX_LAYERS; l++) cfg.b[l] = B_W'(job.b[l]);
      cfg.t2 = T2_W'(job.t2());
      cfg.cap = CAP_W'(job.t1 + job.t2());
      cfg.lmax = LMAX_W'(job.lmax);
      cfg.llr_scale = LLR_SCALE_W'(job.llr_scale);
      cfg.vote_n = VOTE_N_W'(job.vote_n);
      cfg.vbias = VBIAS_W'(job.vbias);
      cfg.group_prbs = GROUP_PRBS_W'(job.group_prbs);
      return cfg;
    endfunction

    // A-priori values of one RE in level order and metric units: the byte of
    // layer perm[k], -128 taken as -127, times APRI_SCALE. Interferer levels
    // and levels at or above NT carry none.
    static function automatic apri_scaled_t apri_of(tb_job job, qr_out_t qr_out, int re);
      apri_scaled_t lanes;
      int first[MAX_LAYERS];
      int offset;
      lanes = '0;
      if (!job.apri || job.apri_byte.size() < (re + 1) * job.llrs_per_re()) return lanes;
      offset = re * job.llrs_per_re();
      for (int l = 0; l < job.out_layers(); l++) begin
        first[l] = offset;
        offset += bits_of(job.mod[l]);
      end
      for (int k = 0; k < job.nt; k++) begin
        int layer;
        layer = int'(qr_out.perm[k]);
        if (layer >= job.out_layers()) continue;
        for (int q = 0; q < bits_of(job.mod[layer]); q++) begin
          int value;
          value = int'($signed(job.apri_byte[first[layer]+q]));
          if (value == -128) value = -127;
          lanes[k][q].sign = value < 0;
          lanes[k][q].magnitude = APRI_METRIC_W'((value < 0 ? -value : value) * job.apri_scale);
        end
      end
      return lanes;
    endfunction

    // Every RE of the job as the block must deliver it when its input is whole
    static function automatic void predict(tb_job job, int ill_cond);
      job_cfg_t cfg;
      int count;
      int groups;
      if (job.ni > 0) begin
        predict_intf(job, ill_cond);
        return;
      end
      cfg = job_config(job);
      count = job.llrs_per_re();
      groups = job.num_prbs() * GROUPS_PER_PRB;
      job.model_llr = new[job.num_res() * count];
      job.model_erase = new[job.num_res()];
      for (int g = 0; g < groups; g++) begin
        group_t group;
        qr_out_t qr_out;
        logic [ERASE_W-1:0] input_erase;
        int prb_index;
        prb_index = g / GROUPS_PER_PRB;
        group = '0;
        group.slot = '0;
        group.last = (g == groups - 1);
        group.symbol = SYM_W'(job.sym_first + prb_index / job.prb_count);
        group.prb = PRB_W'(job.prb_first + prb_index % job.prb_count);
        group.sub = SUB_W'(g % GROUPS_PER_PRB);
        input_erase = '0;
        if (job.sigma2[prb_index] == 0) input_erase[ERASE_SIGMA0] = 1'b1;
        if (job.sat[prb_index]) input_erase[ERASE_SATURATED] = 1'b1;
        group.erase  = input_erase;
        group.sigma2 = job.sigma2[prb_index];
        group.nr8 = job.nr == 8;
        for (int r = 0; r < job.nr; r++) begin
          for (int l = 0; l < MAX_LAYERS; l++) group.h[r][l] = job.h_row(g, r)[32*l+:32];
        end
        dsd_model_qr(group, cfg, ILL_COND_W'(ill_cond), qr_out);
        for (int s = 0; s < GROUP_RES; s++) begin
          int re;
          rx_t rx;
          logic [4*32-1:0] ybar;
          bit saturated;
          re = g * GROUP_RES + s;
          rx = '0;
          rx.nr8 = job.nr == 8;
          for (int r = 0; r < job.nr; r++) rx.y[r] = job.y_word(re, r);
          dsd_model_rotate(qr_out, rx, 3'(job.nt), ybar, saturated);
          job.model_erase[re] = (qr_out.erase != 0) || (input_erase != 0) || saturated;
          for (int i = 0; i < count; i++) job.model_llr[re*count+i] = 8'h00;
          if (!job.model_erase[re]) begin
            task_t task_in;
            result_t result;
            llr_out_t llr_out;
            int offset;
            task_in = '0;
            task_in.tag.index = TAG_W'(re);
            task_in.nt = 3'(job.nt);
            for (int k = 0; k < MAX_LAYERS; k++) begin
              task_in.level_mod[k] = cfg.mod[qr_out.perm[k]];
              task_in.ybar[k] = ybar[32*k+:32];
              task_in.weight[k] = qr_out.weight[k];
              task_in.factor[k] = qr_out.factor[k];
            end
            task_in.rbar = qr_out.rbar;
            task_in.t1 = cfg.t1;
            task_in.b = cfg.b;
            task_in.cap = cfg.cap;
            task_in.lmax = cfg.lmax;
            task_in.run = RUN_DECIDED;
            task_in.ns = 3'(job.nt);
            task_in.s1_limit = cfg.t1;
            task_in.drop = qr_out.drop;
            for (int k = 0; k < job.nt; k++) task_in.alphabet[k] = CAND_W'(1) << task_in.level_mod[k];
            task_in.iterative = job.apri;
            task_in.apri = apri_of(job, qr_out, re);
            dsd_model_engine(task_in, result);
            dsd_model_llr_job(result, cfg.lmax, cfg.llr_scale, llr_out);
            offset = re * count;
            for (int l = 0; l < job.nt; l++) begin
              int level;
              level = 0;
              for (int k = 0; k < job.nt; k++) if (int'(qr_out.perm[k]) == l) level = k;
              for (int q = 0; q < bits_of(job.mod[l]); q++) begin
                job.model_llr[offset] = llr_out.llr[level][q];
                offset++;
              end
            end
          end
        end
      end
      job.model_valid = 1;
    endfunction

    // Task of one run with the level layout of the job's interference mode
    static function automatic task_t intf_task(tb_job job, job_cfg_t cfg, intf_re_t entry, int re, run_e run,
                                        int decision[NI_MAX], int cls_group);
      task_t task_in;
      task_in = '0;
      task_in.tag.index = TAG_W'(re);
      task_in.nt = 3'(job.nt);
      task_in.ns = 3'(job.ns);
      task_in.run = run;
      task_in.drop = entry.qr_out.drop;
      task_in.cls_group = CLS_GROUP_W'(cls_group);
      for (int k = 0; k < MAX_LAYERS; k++) begin
        int layer;
        layer = int'(entry.qr_out.perm[k]);
        task_in.ybar[k] = entry.ybar[32*k+:32];
        task_in.weight[k] = entry.qr_out.weight[k];
        task_in.factor[k] = entry.qr_out.factor[k];
        if (k >= job.nt) continue;
        if (layer < job.ns) begin
          task_in.level_mod[k] = cfg.mod[layer];
          task_in.alphabet[k] = CAND_W'(1) << cfg.mod[layer];
        end else begin
          int cand_set;
          cand_set = int'(cfg.cand[layer-job.ns]);
          task_in.level_interferer[k] = 1'b1;
          task_in.level_index[k] = 1'((layer - job.ns) & 1);
          task_in.level_mod[k] = mod_e'(finest_of(cand_set));
          task_in.alphabet[k] = (run == RUN_EXTENDED) ? CAND_W'(cand_set) :
              CAND_W'(1) << decision[layer-job.ns];
        end
      end
      task_in.iterative = job.apri;
      task_in.apri = apri_of(job, entry.qr_out, re);
      task_in.rbar = entry.qr_out.rbar;
      task_in.t1 = cfg.t1;
      task_in.b = cfg.b;
      task_in.cap = cfg.cap;
      task_in.lmax = cfg.lmax;
      task_in.s1_limit = cfg.t1;
      if (run == RUN_EXTENDED) begin
        task_in.s1_limit = T1_W'((int'(cfg.t1) < int'(cfg.cap) - job.nt) ? int'(cfg.t1) :
                                 int'(cfg.cap) - job.nt);
      end
      return task_in;
    endfunction

    static function automatic int intf_decide(int cand_set, int votes[4], int vbias);
      int lowest;
      int decision;
      bit [3:0][VOTE_W-1:0] packed_votes;
      lowest = lowest_of(cand_set);
      decision = lowest;
      for (int m = 3; m > lowest; m--) begin
        if (((cand_set >> m) & 1) && votes[lowest] + vbias < votes[m]) begin
          decision = m;
          break;
        end
      end
      for (int m = 0; m < 4; m++) packed_votes[m] = VOTE_W'(votes[m]);
      if (dsd_model_decide(CAND_W'(cand_set), packed_votes, VBIAS_W'(vbias)) != decision) begin
        $display("model decides %0d, testbench %0d: CAND %b, votes %0d %0d %0d %0d, VBIAS %0d",
                 dsd_model_decide(CAND_W'(cand_set), packed_votes, VBIAS_W'(vbias)), decision,
                 cand_set[3:0], votes[0], votes[1], votes[2], votes[3], vbias);
        intf_model_faults++;
      end
      return decision;
    endfunction

    // One run through the model; an extended run gives its park record
    static function automatic void intf_engine(task_t task_in, output result_t result, output park_t park);
      int parked;
      int kind;
      int limit;
      parked = dsd_model_engine_run(task_in, result, park);
      if (parked != (task_in.run == RUN_EXTENDED)) begin
        $display("model parks %0d for run %0d", parked, task_in.run);
        intf_model_faults++;
      end
      kind = (task_in.run == RUN_EXTENDED) ? 1 : (task_in.run == RUN_RESUME) ? 2 :
          (task_in.visits_start != 0) ? 3 : 0;
      limit = dsd_model_s1_limit(kind, int'(task_in.t1), int'(task_in.cap), int'(task_in.nt),
                                 int'(task_in.ns), int'(task_in.visits_start));
      if (kind != 2 && limit != int'(task_in.s1_limit)) begin
        $display("model S1 %0d, testbench %0d for run kind %0d", limit, task_in.s1_limit, kind);
        intf_model_faults++;
      end
    endfunction

    // LLR bytes of the desired layers, in original layer order
    static function automatic void intf_store(tb_job job, intf_re_t entry, int re, result_t result);
      llr_out_t llr_out;
      int count;
      int offset;
      count = job.llrs_per_re();
      dsd_model_llr_job(result, LMAX_W'(job.lmax), 8'(job.llr_scale), llr_out);
      offset = re * count;
      for (int l = 0; l < job.ns; l++) begin
        int level;
        level = 0;
        for (int k = 0; k < job.nt; k++) if (int'(entry.qr_out.perm[k]) == l) level = k;
        for (int q = 0; q < bits_of(job.mod[l]); q++) begin
          job.model_llr[offset] = llr_out.llr[level][q];
          offset++;
        end
      end
      job.model_visits[re] = int'(result.visits);
    endfunction

    // Windows, votes, decisions and the runs of the detection chapter,
    // composed from the model's QR unit, rotation, engine and LLR unit
    static function automatic void predict_intf(tb_job job, int ill_cond, int forced0 = -1, int forced1 = -1);
      job_cfg_t cfg;
      intf_re_t entry[];
      int count;
      int groups;
      int res;
      int prb_in_symbol;
      cfg = job_config(job);
      cfg.order_modified = 1'b1;
      count = job.llrs_per_re();
      groups = job.num_prbs() * GROUPS_PER_PRB;
      res = job.num_res();
      job.model_llr = new[res * count];
      job.model_erase = new[res];
      job.model_visits = new[res];
      job.model_rerun = new[res];
      job.model_resume = new[res];
      job.model_groups.delete();
      job.model_dropped_levels = 0;
      entry = new[res];
      foreach (job.model_llr[i]) job.model_llr[i] = 8'h00;

      // QR unit and rotation
      for (int g = 0; g < groups; g++) begin
        group_t group;
        qr_out_t qr_out;
        logic [ERASE_W-1:0] input_erase;
        int prb_index;
        prb_index = g / GROUPS_PER_PRB;
        group = '0;
        group.last = (g == groups - 1);
        group.symbol = SYM_W'(job.sym_first + prb_index / job.prb_count);
        group.prb = PRB_W'(job.prb_first + prb_index % job.prb_count);
        group.sub = SUB_W'(g % GROUPS_PER_PRB);
        input_erase = '0;
        if (job.sigma2[prb_index] == 0) input_erase[ERASE_SIGMA0] = 1'b1;
        if (job.sat[prb_index]) input_erase[ERASE_SATURATED] = 1'b1;
        group.erase  = input_erase;
        group.sigma2 = job.sigma2[prb_index];
        group.nr8 = job.nr == 8;
        for (int r = 0; r < job.nr; r++) begin
          for (int l = 0; l < MAX_LAYERS; l++) group.h[r][l] = job.h_row(g, r)[32*l+:32];
        end
        dsd_model_qr(group, cfg, ILL_COND_W'(ill_cond), qr_out);
        job.model_dropped_levels += $countones(qr_out.drop);
        for (int s = 0; s < GROUP_RES; s++) begin
          int re;
          rx_t rx;
          bit saturated;
          re = g * GROUP_RES + s;
          rx = '0;
          rx.nr8 = job.nr == 8;
          for (int r = 0; r < job.nr; r++) rx.y[r] = job.y_word(re, r);
          entry[re].qr_out = qr_out;
          dsd_model_rotate(qr_out, rx, 3'(job.nt), entry[re].ybar, saturated);
          entry[re].erased = (qr_out.erase != 0) || (input_erase != 0) || saturated;
          job.model_erase[re] = entry[re].erased;
        end
      end

      // Classification groups: G PRBs of one symbol from the job's first PRB
      prb_in_symbol = 0;
      for (int first = 0; first < res; ) begin
        cls_group_t group;
        int prbs;
        int cls_number;
        int no_decision[NI_MAX];
        park_t park[];
        prbs = (job.prb_count - prb_in_symbol < job.group_prbs) ? job.prb_count - prb_in_symbol :
            job.group_prbs;
        if (prbs < 1 || job.vote_n < 1) break;
        group = '{default: 0};
        group.first_re = first;
        group.res = prbs * RES_PER_PRB;
        group.size = (job.vote_n < group.res) ? job.vote_n : group.res;
        cls_number = job.model_groups.size();
        no_decision = '{default: 0};
        park = new[group.size];

        // window: extended runs park, the others abstain
        for (int w = 0; w < group.size; w++) begin
          int re;
          bit any_level;
          re = first + w;
          if (entry[re].erased) begin
            group.abstains++;
            continue;
          end
          any_level = 0;
          for (int k = job.ns; k < job.nt; k++) if (!entry[re].qr_out.drop[k]) any_level = 1;
          if (!any_level) begin
            result_t result;
            park_t unused;
            group.abstains++;
            intf_engine(intf_task(job, cfg, entry[re], re, RUN_DECIDED, no_decision, cls_number),
                        result, unused);
            intf_store(job, entry[re], re, result);
            continue;
          end
          group.voters++;
          begin
            result_t unused;
            intf_engine(intf_task(job, cfg, entry[re], re, RUN_EXTENDED, no_decision, cls_number),
                        unused, park[w]);
          end
          for (int i = 0; i < job.ni; i++) begin
            if (park[w].vote[i].valid) group.votes[i][int'(park[w].vote[i].modulation)]++;
          end
        end

        // decision
        for (int i = 0; i < job.ni; i++) begin
          group.decision[i] = intf_decide((job.cand >> (4 * i)) & 15, group.votes[i], job.vbias);
        end
        if (forced0 >= 0) group.decision[0] = forced0;
        if (forced1 >= 0) group.decision[1] = forced1;

        // every RE of the group after the decision
        for (int w = 0; w < group.res; w++) begin
          int re;
          task_t task_in;
          result_t result;
          bit agree;
          re = first + w;
          if (entry[re].erased) continue;
          if (w < group.size) begin
            bit any_level;
            any_level = 0;
            for (int k = job.ns; k < job.nt; k++) if (!entry[re].qr_out.drop[k]) any_level = 1;
            if (!any_level) continue;
            agree = 1;
            for (int i = 0; i < job.ni; i++) begin
              if (park[w].vote[i].valid && int'(park[w].vote[i].modulation) != group.decision[i]) begin
                agree = 0;
              end
            end
            task_in = intf_task(job, cfg, entry[re], re, agree ? RUN_RESUME : RUN_DECIDED,
                                group.decision, cls_number);
            task_in.visits_start = park[w].visits;
            task_in.path = park[w].path;
            task_in.resume_s1_cap_hit = park[w].s1_cap_hit;
            if (agree) begin
              task_in.s1_limit = '0;
              group.resumes++;
              job.model_resume[re] = 1;
            end else begin
              int limit;
              limit = int'(cfg.cap) - int'(park[w].visits) - job.ns * (job.ns + 1) / 2;
              if (int'(cfg.t1) < limit) limit = int'(cfg.t1);
              if (limit < job.nt) limit = job.nt;
              task_in.s1_limit = T1_W'(limit);
              group.reruns++;
              job.model_rerun[re] = 1;
            end
          end else begin
            task_in = intf_task(job, cfg, entry[re], re, RUN_DECIDED, group.decision, cls_number);
          end
          begin
            park_t unused;
            intf_engine(task_in, result, unused);
          end
          intf_store(job, entry[re], re, result);
        end

        job.model_groups.push_back(group);
        first += group.res;
        prb_in_symbol += prbs;
        if (prb_in_symbol == job.prb_count) prb_in_symbol = 0;
      end
      job.model_valid = 1;
    endfunction
  endclass

  function automatic bit model_ready();
    return tb_expect::model_ready();
  endfunction

  function automatic void predict(tb_job job, int ill_cond);
    tb_expect::predict(job, ill_cond);
  endfunction

  function automatic void predict_intf(tb_job job, int ill_cond, int forced0 = -1, int forced1 = -1);
    tb_expect::predict_intf(job, ill_cond, forced0, forced1);
  endfunction

endpackage
