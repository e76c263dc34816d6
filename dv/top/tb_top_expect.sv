// Expected LLRs of a job, composed from the reference model's units
package tb_top_expect_pkg;
  import dsd_pkg::*;
  import dsd_model_pkg::*;
  import tb_top_pkg::*;

  function automatic bit model_ready();
    return dsd_model_layout_ok();
  endfunction

  function automatic job_cfg_t job_config(tb_job job);
    job_cfg_t cfg;
    cfg = '0;
    cfg.reject = 1'b0;
    cfg.seq = SEQ_W'(job.seq);
    cfg.nt = 3'(job.nt);
    cfg.ns = 3'(job.ns);
    cfg.ni = 2'(job.ni);
    cfg.order_modified = job.order[0];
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

  // Every RE of the job as the block must deliver it when its input is whole
  function automatic void predict(tb_job job, int ill_cond);
    job_cfg_t cfg;
    int count;
    int groups;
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
      for (int r = 0; r < NUM_RX; r++) begin
        for (int l = 0; l < MAX_LAYERS; l++) group.h[r][l] = job.h_beat[g*NUM_RX+r][32*l+:32];
      end
      dsd_model_qr(group, cfg, ILL_COND_W'(ill_cond), qr_out);
      for (int s = 0; s < GROUP_RES; s++) begin
        int re;
        rx_t rx;
        logic [4*32-1:0] ybar;
        bit saturated;
        re = g * GROUP_RES + s;
        rx = '0;
        for (int r = 0; r < NUM_RX; r++) rx.y[r] = job.y_beat[re][32*r+:32];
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
          dsd_model_engine(task_in, result);
          dsd_model_llr(result, cfg.llr_scale, llr_out);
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

endpackage
