// Group stimulus and the exact-integer whitening model of the testbench.
package tb_whiten_pkg;

  import pra_pkg::*;

  localparam real Pi = 3.14159265358979323846;
  localparam int Lanes = StreamLanes;

  // SMALL HELPERS
  function automatic real uniform();
    return (real'($urandom % 1000000) + 0.5) / 1000000.0;
  endfunction

  function automatic real gauss();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * Pi * uniform());
  endfunction

  function automatic longint round_shift(longint value, int shift);
    if (shift > 0) begin
      return (value + (longint'(1) <<< (shift - 1))) >>> shift;
    end
    return value <<< (-shift);
  endfunction

  function automatic longint saturate(longint value, int width);
    longint top;
    top = (longint'(1) <<< (width - 1)) - 1;
    if (value > top) return top;
    if (value < -top - 1) return -top - 1;
    return value;
  endfunction

  function automatic int quantize(real value, int frac, int width);
    real scaled;
    longint raw;
    scaled = value * (2.0 ** frac);
    raw = longint'($floor(scaled + 0.5));
    return int'(saturate(raw, width));
  endfunction

  function automatic real qam_scale(pra_qam_e qam);
    case (qam)
      QamQpsk: return 1.0 / $sqrt(2.0);
      Qam16:   return 1.0 / $sqrt(10.0);
      Qam64:   return 1.0 / $sqrt(42.0);
      default: return 1.0 / $sqrt(170.0);
    endcase
  endfunction

  // ONE GROUP
  class whiten_group;
    int gid;
    int n_rx;
    int n_layers;
    int n_blocks;
    int group_size;
    int re_count;
    bit drop;
    int drop_beats;  // channel beats sent before a dropped close
    bit partial_re;  // send part of the first incomplete RE
    int pause_before_close;
    int fact_delay;
    pra_job_t job;
    pra_fact_t fact;
    int exp;
    int perm[MaxLayers];
    int h_re[MaxRx][MaxLayers];
    int h_im[MaxRx][MaxLayers];
    int y_re[MaxGroupSize][MaxRx];
    int y_im[MaxGroupSize][MaxRx];
    longint a_re[MaxLayers][MaxRx];
    longint a_im[MaxLayers][MaxRx];
    pra_cplx_z_t z[MaxGroupSize][MaxLayers];
    real m_re_d[MaxLayers][MaxLayers];
    real m_im_d[MaxLayers][MaxLayers];
    real a_rel_err;
    int slot;
    int released;

    // Loop limits as variables keep the simulator from unrolling the loops
    int rx_limit = MaxRx;
    int layer_limit = MaxLayers;
    int re_limit = MaxGroupSize;

    function new(int id, int rx, int layers, int size, int count, real cond);
      gid = id;
      n_rx = rx;
      n_layers = layers;
      n_blocks = (rx + Lanes - 1) / Lanes;
      group_size = size;
      re_count = count;
      drop = 1'b0;
      drop_beats = 0;
      partial_re = 1'b0;
      pause_before_close = 0;
      fact_delay = 0;
      slot = -1;
      released = 0;
      make_job();
      make_channel(cond);
      make_factor();
      make_samples();
      form_a();
      whiten();
      a_precision();
    endfunction

    function void make_job();
      job = '0;
      job.seq = SeqW'(gid);
      job.n_rx = RxW'(n_rx);
      job.n_layers = LayerW'(n_layers);
      for (int layer = 0; layer < layer_limit; layer++) begin
        job.qam[layer] = pra_qam_e'($urandom % 4);
      end
      job.k = KW'(32);
      job.segments = SegW'(16);
      job.alpha = AlphaW'($urandom);
      job.n0 = N0W'($urandom);
      job.gain = GainW'($urandom);
      job.group_size = ReCntW'(group_size);
      job.mmse = 1'($urandom);
      job.fill = pra_fill_e'($urandom % 2);
    endfunction

    // H = amp * Q diag(s) W with orthonormal Q and unitary W, so the
    // condition number is cond before quantization.
    function void make_channel(real cond);
      real q_re[MaxRx][MaxLayers];
      real q_im[MaxRx][MaxLayers];
      real w_re[MaxLayers][MaxLayers];
      real w_im[MaxLayers][MaxLayers];
      real sv[MaxLayers];
      real amp;
      real amp_max;
      orthonormal(n_rx, q_re, q_im);
      begin
        real u_re[MaxRx][MaxLayers];
        real u_im[MaxRx][MaxLayers];
        orthonormal(n_layers, u_re, u_im);
        for (int row = 0; row < layer_limit; row++) begin
          for (int col = 0; col < layer_limit; col++) begin
            w_re[row][col] = u_re[row][col];
            w_im[row][col] = u_im[row][col];
          end
        end
      end
      for (int k = 0; k < n_layers; k++) begin
        sv[k] = (n_layers == 1) ? 1.0 : cond ** (-real'(k) / real'(n_layers - 1));
      end
      amp_max = 0.3 * $sqrt(real'(n_rx));
      if (amp_max > 2.5) amp_max = 2.5;
      amp = amp_max * (2.0 ** (-7.0 * uniform()));
      for (int ant = 0; ant < rx_limit; ant++) begin
        for (int layer = 0; layer < layer_limit; layer++) begin
          real acc_re;
          real acc_im;
          acc_re = 0.0;
          acc_im = 0.0;
          for (int k = 0; k < n_layers; k++) begin
            acc_re += sv[k] * (q_re[ant][k] * w_re[k][layer] - q_im[ant][k] * w_im[k][layer]);
            acc_im += sv[k] * (q_re[ant][k] * w_im[k][layer] + q_im[ant][k] * w_re[k][layer]);
          end
          if (ant < n_rx && layer < n_layers) begin
            h_re[ant][layer] = quantize(amp * acc_re, 15, 16);
            h_im[ant][layer] = quantize(amp * acc_im, 15, 16);
          end else begin
            h_re[ant][layer] = int'($signed(16'($urandom)));
            h_im[ant][layer] = int'($signed(16'($urandom)));
          end
        end
      end
    endfunction

    function void orthonormal(int rows, output real v_re[MaxRx][MaxLayers],
                              output real v_im[MaxRx][MaxLayers]);
      for (int row = 0; row < rx_limit; row++) begin
        for (int col = 0; col < layer_limit; col++) begin
          v_re[row][col] = (row < rows) ? gauss() : 0.0;
          v_im[row][col] = (row < rows) ? gauss() : 0.0;
        end
      end
      for (int col = 0; col < n_layers; col++) begin
        real norm;
        for (int prev = 0; prev < col; prev++) begin
          real dot_re;
          real dot_im;
          dot_re = 0.0;
          dot_im = 0.0;
          for (int row = 0; row < rows; row++) begin
            dot_re += v_re[row][prev] * v_re[row][col] + v_im[row][prev] * v_im[row][col];
            dot_im += v_re[row][prev] * v_im[row][col] - v_im[row][prev] * v_re[row][col];
          end
          for (int row = 0; row < rows; row++) begin
            v_re[row][col] -= dot_re * v_re[row][prev] - dot_im * v_im[row][prev];
            v_im[row][col] -= dot_re * v_im[row][prev] + dot_im * v_re[row][prev];
          end
        end
        norm = 0.0;
        for (int row = 0; row < rows; row++) begin
          norm += v_re[row][col] ** 2 + v_im[row][col] ** 2;
        end
        norm = $sqrt(norm);
        for (int row = 0; row < rows; row++) begin
          v_re[row][col] /= norm;
          v_im[row][col] /= norm;
        end
      end
    endfunction

    // Factor of the scaled, permuted Gram matrix: P^T G P = L'^H L' with L'
    // lower triangular, solved from the last depth upward.
    function void make_factor();
      real g_re[MaxLayers][MaxLayers];
      real g_im[MaxLayers][MaxLayers];
      real l_re[MaxLayers][MaxLayers];
      real l_im[MaxLayers][MaxLayers];
      real max_diag;
      real scale;
      for (int row = 0; row < n_layers; row++) begin
        for (int col = 0; col < n_layers; col++) begin
          g_re[row][col] = 0.0;
          g_im[row][col] = 0.0;
          for (int ant = 0; ant < n_rx; ant++) begin
            g_re[row][col] += real'(h_re[ant][row]) * real'(h_re[ant][col])
                + real'(h_im[ant][row]) * real'(h_im[ant][col]);
            g_im[row][col] += real'(h_re[ant][row]) * real'(h_im[ant][col])
                - real'(h_im[ant][row]) * real'(h_re[ant][col]);
          end
          g_re[row][col] /= 2.0 ** 30;
          g_im[row][col] /= 2.0 ** 30;
        end
      end
      max_diag = 0.0;
      for (int k = 0; k < n_layers; k++) begin
        if (g_re[k][k] > max_diag) max_diag = g_re[k][k];
      end
      exp = 0;
      while (exp > -32 && max_diag * (2.0 ** exp) >= 1.0) exp -= 2;
      while (exp < 30 && max_diag * (2.0 ** exp) < 0.25) exp += 2;
      scale = 2.0 ** exp;

      for (int k = 0; k < layer_limit; k++) perm[k] = k;
      for (int k = n_layers - 1; k > 0; k--) begin
        int other;
        int swap;
        other = int'($urandom % (k + 1));
        swap = perm[k];
        perm[k] = perm[other];
        perm[other] = swap;
      end

      for (int row = 0; row < layer_limit; row++) begin
        for (int col = 0; col < layer_limit; col++) begin
          l_re[row][col] = 0.0;
          l_im[row][col] = 0.0;
        end
      end
      for (int k = n_layers - 1; k >= 0; k--) begin
        real diag;
        diag = g_re[perm[k]][perm[k]] * scale;
        for (int m = k + 1; m < n_layers; m++) diag -= l_re[m][k] ** 2 + l_im[m][k] ** 2;
        if (diag < 1e-9) diag = 1e-9;
        l_re[k][k] = $sqrt(diag);
        for (int j = 0; j < k; j++) begin
          real acc_re;
          real acc_im;
          acc_re = g_re[perm[k]][perm[j]] * scale;
          acc_im = g_im[perm[k]][perm[j]] * scale;
          for (int m = k + 1; m < n_layers; m++) begin
            acc_re -= l_re[m][k] * l_re[m][j] + l_im[m][k] * l_im[m][j];
            acc_im -= l_re[m][k] * l_im[m][j] - l_im[m][k] * l_re[m][j];
          end
          l_re[k][j] = acc_re / l_re[k][k];
          l_im[k][j] = acc_im / l_re[k][k];
        end
      end

      // M = L'^-1 by forward substitution
      for (int col = 0; col < layer_limit; col++) begin
        for (int row = 0; row < layer_limit; row++) begin
          m_re_d[row][col] = 0.0;
          m_im_d[row][col] = 0.0;
        end
      end
      for (int col = 0; col < n_layers; col++) begin
        m_re_d[col][col] = 1.0 / l_re[col][col];
        for (int row = col + 1; row < n_layers; row++) begin
          real acc_re;
          real acc_im;
          acc_re = 0.0;
          acc_im = 0.0;
          for (int k = col; k < row; k++) begin
            acc_re += l_re[row][k] * m_re_d[k][col] - l_im[row][k] * m_im_d[k][col];
            acc_im += l_re[row][k] * m_im_d[k][col] + l_im[row][k] * m_re_d[k][col];
          end
          m_re_d[row][col] = -acc_re / l_re[row][row];
          m_im_d[row][col] = -acc_im / l_re[row][row];
        end
      end

      fact = '0;
      fact.grp.job = job;
      fact.grp.exp = ExpW'(exp);
      fact.grp.rank_deficient = 1'($urandom);
      for (int k = 0; k < layer_limit; k++) fact.grp.perm[k] = LayerIdxW'(perm[k]);
      fact.grp.radius = MetricW'($urandom);
      fact.grp.seg_step = MetricW'($urandom);
      fact.grp.llr_scale = (ScaleMantW + ScaleExpW)'($urandom);
      for (int k = 0; k < layer_limit; k++) fact.grp.bias[k] = MetricW'($urandom);
      for (int row = 0; row < layer_limit; row++) begin
        for (int col = 0; col < layer_limit; col++) begin
          real c;
          c = qam_scale(job.qam[perm[col]]);
          if (row < n_layers && col < n_layers) begin
            fact.m[row][col].re = MW'(quantize(m_re_d[row][col], MFracW, MW));
            fact.m[row][col].im = MW'(quantize(m_im_d[row][col], MFracW, MW));
            fact.l[row][col].re = LW'(quantize(l_re[row][col] * c, LFracW, LW));
            fact.l[row][col].im = LW'(quantize(l_im[row][col] * c, LFracW, LW));
          end else begin
            fact.m[row][col] = (2 * MW)'({$urandom, $urandom});
            fact.l[row][col] = (2 * LW)'({$urandom, $urandom});
          end
        end
      end
      // Entries above the diagonal are not part of M or L
      for (int row = 0; row < n_layers; row++) begin
        for (int col = row + 1; col < layer_limit; col++) begin
          fact.m[row][col] = (2 * MW)'({$urandom, $urandom});
          fact.l[row][col] = (2 * LW)'({$urandom, $urandom});
        end
      end
    endfunction

    function void make_samples();
      for (int re = 0; re < re_limit; re++) begin
        bit full_scale;
        real sigma;
        real x_re[MaxLayers];
        real x_im[MaxLayers];
        full_scale = ($urandom % 10) == 0;
        sigma = 0.05 * uniform();
        for (int layer = 0; layer < n_layers; layer++) begin
          int top;
          top = int'(qam_max_coord(job.qam[layer]));
          x_re[layer] = real'(2 * int'($urandom % (top + 1)) - top) * qam_scale(job.qam[layer]);
          x_im[layer] = real'(2 * int'($urandom % (top + 1)) - top) * qam_scale(job.qam[layer]);
        end
        for (int ant = 0; ant < rx_limit; ant++) begin
          if (full_scale || ant >= n_rx) begin
            y_re[re][ant] = int'($signed(16'($urandom)));
            y_im[re][ant] = int'($signed(16'($urandom)));
          end else begin
            real acc_re;
            real acc_im;
            acc_re = sigma * gauss();
            acc_im = sigma * gauss();
            for (int layer = 0; layer < n_layers; layer++) begin
              acc_re += (real'(h_re[ant][layer]) * x_re[layer]
                         - real'(h_im[ant][layer]) * x_im[layer]) / 32768.0;
              acc_im += (real'(h_re[ant][layer]) * x_im[layer]
                         + real'(h_im[ant][layer]) * x_re[layer]) / 32768.0;
            end
            y_re[re][ant] = quantize(acc_re, 15, 16);
            y_im[re][ant] = quantize(acc_im, 15, 16);
          end
        end
      end
    endfunction

    // Factors that hit the rounding ties (mode 1) or the saturation and
    // shift limits (mode 2) of A and z
    function void override_factor(int mode);
      if (mode == 1) begin
        exp = 0;
      end else begin
        exp = 2 * (int'($urandom % 32) - 16);
      end
      fact.grp.exp = ExpW'(exp);
      for (int row = 0; row < n_layers; row++) begin
        for (int col = 0; col <= row; col++) begin
          if (mode == 1) begin
            fact.m[row][col].re = MW'((int'($urandom % 64) - 32) * (1 << 21));
            fact.m[row][col].im = MW'((int'($urandom % 64) - 32) * (1 << 21));
          end else begin
            fact.m[row][col].re = MW'($urandom);
            fact.m[row][col].im = MW'($urandom);
          end
        end
      end
      if (mode == 1) begin
        for (int re = 0; re < re_limit; re++) begin
          for (int ant = 0; ant < n_rx; ant++) begin
            y_re[re][ant] = (int'($urandom % 31) - 15) * 2048;
            y_im[re][ant] = (int'($urandom % 31) - 15) * 2048;
          end
        end
      end
      form_a();
      whiten();
      a_rel_err = 0.0;
    endfunction

    // EXACT MODEL
    function void form_a();
      int shift;
      shift = 22 - (exp >>> 1);
      for (int depth = 0; depth < layer_limit; depth++) begin
        for (int ant = 0; ant < rx_limit; ant++) begin
          longint sum_re;
          longint sum_im;
          sum_re = 0;
          sum_im = 0;
          if (depth < n_layers && ant < n_rx) begin
            for (int term = depth; term < n_layers; term++) begin
              longint m_re;
              longint m_im;
              longint hh_re;
              longint hh_im;
              m_re  = longint'($signed(fact.m[term][depth].re));
              m_im  = longint'($signed(fact.m[term][depth].im));
              hh_re = longint'(h_re[ant][perm[term]]);
              hh_im = longint'(h_im[ant][perm[term]]);
              sum_re += m_re * hh_re - m_im * hh_im;
              sum_im += m_re * hh_im + m_im * hh_re;
            end
            a_re[depth][ant] = saturate(round_shift(sum_re, shift), 18);
            a_im[depth][ant] = saturate(round_shift(-sum_im, shift), 18);
          end else begin
            a_re[depth][ant] = 0;
            a_im[depth][ant] = 0;
          end
        end
      end
    endfunction

    function void whiten();
      int shift;
      shift = 12 - (exp >>> 1);
      for (int re = 0; re < re_limit; re++) begin
        for (int depth = 0; depth < layer_limit; depth++) begin
          longint sum_re;
          longint sum_im;
          sum_re = 0;
          sum_im = 0;
          for (int ant = 0; ant < n_rx; ant++) begin
            sum_re += a_re[depth][ant] * longint'(y_re[re][ant])
                - a_im[depth][ant] * longint'(y_im[re][ant]);
            sum_im += a_re[depth][ant] * longint'(y_im[re][ant])
                + a_im[depth][ant] * longint'(y_re[re][ant]);
          end
          z[re][depth].re = ZW'(saturate(round_shift(sum_re, shift), ZW));
          z[re][depth].im = ZW'(saturate(round_shift(sum_im, shift), ZW));
        end
      end
    endfunction

    // Relative Frobenius error of the model's A against A from the unrounded M
    function void a_precision();
      real err;
      real ref_norm;
      real hs;
      err = 0.0;
      ref_norm = 0.0;
      hs = (2.0 ** (real'(exp) / 2.0)) / 32768.0;
      for (int depth = 0; depth < n_layers; depth++) begin
        for (int ant = 0; ant < n_rx; ant++) begin
          real ref_re;
          real ref_im;
          ref_re = 0.0;
          ref_im = 0.0;
          for (int term = depth; term < n_layers; term++) begin
            real hh_re;
            real hh_im;
            hh_re = real'(h_re[ant][perm[term]]) * hs;
            hh_im = real'(h_im[ant][perm[term]]) * hs;
            ref_re += m_re_d[term][depth] * hh_re - m_im_d[term][depth] * hh_im;
            ref_im -= m_re_d[term][depth] * hh_im + m_im_d[term][depth] * hh_re;
          end
          err += (real'(a_re[depth][ant]) / 65536.0 - ref_re) ** 2
              + (real'(a_im[depth][ant]) / 65536.0 - ref_im) ** 2;
          ref_norm += ref_re ** 2 + ref_im ** 2;
        end
      end
      a_rel_err = $sqrt(err / ref_norm);
    endfunction

    // BEATS
    function pra_beat_t beat(pra_beat_kind_e kind, int index, int block);
      pra_beat_t result;
      result = '0;
      result.job = job;
      result.kind = kind;
      result.block = AntBlockW'(block);
      for (int lane = 0; lane < Lanes; lane++) begin
        int ant;
        ant = block * Lanes + lane;
        if (kind == BeatChannel) begin
          result.col = LayerIdxW'(index);
          result.data[lane].re = SampleW'(h_re[ant][index]);
          result.data[lane].im = SampleW'(h_im[ant][index]);
        end else if (kind == BeatSample) begin
          result.re = ReIdxW'(index);
          result.data[lane].re = SampleW'(y_re[index][ant]);
          result.data[lane].im = SampleW'(y_im[index][ant]);
        end
      end
      return result;
    endfunction

    function pra_beat_t close_beat();
      pra_beat_t result;
      result = '0;
      result.job = job;
      result.kind = BeatClose;
      result.drop = drop;
      result.re_count = ReCntW'(drop ? 0 : re_count);
      return result;
    endfunction
  endclass

  // A vector held by an engine model until its reads end and it is released
  class held_vector;
    whiten_group group;
    int re;
    int slot;
    int reads_left;
    longint release_time;
  endclass

  class ctx_read;
    held_vector owner;
    int depth;
    longint due;
  endclass

endpackage
