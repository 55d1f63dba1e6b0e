// =============================================================================
// flw_ldpc_ref_pkg.sv : behavioral decoder, encoder and channel for the bench
// =============================================================================

package flw_ldpc_ref_pkg;

  import flw_pkg::*;
  import flw_code_pkg::*;

  localparam int NB = N_BITS;
  localparam int MAXLEN = 40;
  localparam int CYCLES_AFTER_LAYERS = 161;
  localparam int FIRST_READ = 3;
  localparam int OUT_READ = 8;
  localparam int OUT_WRITE = 15;

  // ===========================================================================
  // Code tables
  // ===========================================================================

  int col_deg[COLUMNS];
  int col_layer[COLUMNS][3];
  int col_shift[COLUMNS][3];
  int lay_len[LAYERS];
  int lay_col[LAYERS][MAXLEN];
  int lay_shift[LAYERS][MAXLEN];
  int pos_of[LAYERS][COLUMNS];

  function automatic void init_tables();
    for (int j = 0; j < COLUMNS; j++) begin
      col_deg[j] = 0;
      for (int g = 0; g < 3; g++) begin
        if (CODE_COLUMN_CIRCS[j][g].valid) begin
          col_layer[j][col_deg[j]] = int'(CODE_COLUMN_CIRCS[j][g].layer);
          col_shift[j][col_deg[j]] = int'(CODE_COLUMN_CIRCS[j][g].shift);
          col_deg[j]++;
        end
      end
      for (int l = 0; l < LAYERS; l++) pos_of[l][j] = -1;
    end
    for (int l = 0; l < LAYERS; l++) lay_len[l] = 0;
    for (int e = 0; e < CODE_EDGES; e++) begin
      int l;
      l = int'(CODE_SCHEDULE[e].layer);
      lay_col[l][lay_len[l]] = int'(CODE_SCHEDULE[e].column);
      lay_shift[l][lay_len[l]] = int'(CODE_SCHEDULE[e].shift);
      pos_of[l][int'(CODE_SCHEDULE[e].column)] = lay_len[l];
      lay_len[l]++;
    end
  endfunction

  // ===========================================================================
  // Encoder and syndrome
  // ===========================================================================

  bit codeword[NB];

  function automatic int rot_index(int j, int i, int s);
    return 256 * j + ((i + s) % 256);
  endfunction

  function automatic void encode_random();
    bit acc[LAYERS][Z];
    bit p[PARITY_COLUMNS][Z];
    for (int b = 0; b < K_BITS; b++) codeword[b] = 1'($urandom);
    for (int l = 0; l < LAYERS; l++) for (int i = 0; i < Z; i++) acc[l][i] = 0;
    for (int j = 0; j < INFO_COLUMNS; j++) begin
      for (int c = 0; c < col_deg[j]; c++) begin
        for (int i = 0; i < Z; i++) begin
          acc[col_layer[j][c]][i] ^= codeword[rot_index(j, i, col_shift[j][c])];
        end
      end
    end
    for (int i = 0; i < Z; i++) begin
      p[0][i] = 0;
      for (int l = 0; l < LAYERS; l++) p[0][i] ^= acc[l][i];
    end
    for (int i = 0; i < Z; i++) p[1][i] = acc[0][i] ^ p[0][(i+1)%Z];
    for (int t = 1; t <= 10; t++) begin
      for (int i = 0; i < Z; i++) begin
        p[t+1][i] = acc[t][i] ^ p[t][i] ^ ((t == 6) ? p[0][i] : 1'b0);
      end
    end
    for (int t = 0; t < PARITY_COLUMNS; t++) begin
      for (int i = 0; i < Z; i++) codeword[256*(INFO_COLUMNS+t)+i] = p[t][i];
    end
  endfunction

  // Number of unsatisfied checks of a hard-decision vector
  function automatic int syndrome_weight(const ref bit hard[NB]);
    int weight;
    weight = 0;
    for (int l = 0; l < LAYERS; l++) begin
      for (int i = 0; i < Z; i++) begin
        bit parity;
        parity = 0;
        for (int p = 0; p < lay_len[l]; p++) begin
          parity ^= hard[rot_index(lay_col[l][p], i, lay_shift[l][p])];
        end
        weight += int'(parity);
      end
    end
    return weight;
  endfunction

  // ===========================================================================
  // Channel
  // ===========================================================================

  bit ch_hard[NB];
  int ch_mag[NB];

  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.14159265358979 * u2);
  endfunction

  // BPSK over AWGN at Eb/N0 in dB, LLR quantized in steps of 1/scale
  function automatic void channel(real ebn0_db, real scale);
    real rate;
    real sigma;
    real y;
    real llr;
    int  q;
    rate  = real'(K_BITS) / real'(NB);
    sigma = $sqrt(1.0 / (2.0 * rate * (10.0 ** (ebn0_db / 10.0))));
    for (int b = 0; b < NB; b++) begin
      y   = (codeword[b] ? -1.0 : 1.0) + sigma * gauss();
      llr = 2.0 * y / (sigma * sigma) * scale;
      q   = (llr >= 0.0) ? int'($floor(llr + 0.5)) : -int'($floor(-llr + 0.5));
      if (q > 15) q = 15;
      if (q < -15) q = -15;
      ch_hard[b] = (q < 0) || (q == 0 && y < 0.0);
      ch_mag[b]  = (q < 0) ? -q : q;
    end
  endfunction

  // ===========================================================================
  // Layered min-sum, written out per row
  // ===========================================================================

  int scale_table[16];
  bit committed[LAYERS];
  int st_min1[LAYERS][Z];
  int st_min2[LAYERS][Z];
  int st_idx[LAYERS][Z];
  bit st_sign[LAYERS][Z];
  bit esign[LAYERS][COLUMNS][Z];

  // Results of the last round
  bit out_hard[NB];
  int out_extr[NB];
  int res_layers;
  int res_edges;
  int res_iterations;
  int res_changed;
  bit res_syndrome_zero;
  int res_converged_at;

  function automatic int chv(int b);
    return ch_hard[b] ? -ch_mag[b] : ch_mag[b];
  endfunction

  function automatic int msg(int l, int j, int k);
    int m;
    int t;
    if (!committed[l]) return 0;
    m = (st_idx[l][k] == pos_of[l][j]) ? st_min2[l][k] : st_min1[l][k];
    t = scale_table[m];
    return (st_sign[l][k] ^ esign[l][j][k]) ? -t : t;
  endfunction

  function automatic bit decide(int app, bit channel_hard);
    return (app < 0) || (app == 0 && channel_hard);
  endfunction

  // Returns 1 when every row of the layer has even parity
  function automatic bit process_layer(int l);
    int a_min1[Z];
    int a_min2[Z];
    int a_idx [Z];
    bit a_sign[Z];
    bit a_par [Z];
    bit even;
    for (int i = 0; i < Z; i++) begin
      a_min1[i] = 15;
      a_min2[i] = 15;
      a_idx[i]  = 0;
      a_sign[i] = 0;
      a_par[i]  = 0;
    end
    for (int p = 0; p < lay_len[l]; p++) begin
      int j;
      int s;
      bit new_sign[Z];
      j = lay_col[l][p];
      s = lay_shift[l][p];
      for (int i = 0; i < Z; i++) begin
        int b;
        int q;
        int app;
        int mag;
        bit h;
        b = rot_index(j, i, s);
        q = chv(b);
        for (int c = 0; c < col_deg[j]; c++) begin
          if (col_layer[j][c] != l) begin
            q += msg(col_layer[j][c], j, (i + s - col_shift[j][c] + 512) % 256);
          end
        end
        app = q + msg(l, j, i);
        h   = decide(app, ch_hard[b]);
        mag = (q < 0) ? -q : q;
        if (mag > 15) mag = 15;
        if (mag < a_min1[i]) begin
          a_min2[i] = a_min1[i];
          a_min1[i] = mag;
          a_idx[i]  = p;
        end else if (mag < a_min2[i]) begin
          a_min2[i] = mag;
        end
        a_sign[i] ^= (q < 0);
        a_par[i] ^= h;
        new_sign[i] = (q < 0);
      end
      for (int i = 0; i < Z; i++) esign[l][j][i] = new_sign[i];
    end
    even = 1;
    for (int i = 0; i < Z; i++) begin
      st_min1[l][i] = a_min1[i];
      st_min2[l][i] = a_min2[i];
      st_idx[l][i]  = a_idx[i];
      st_sign[l][i] = a_sign[i];
      if (a_par[i]) even = 0;
    end
    committed[l] = 1;
    return even;
  endfunction

  // First read cycle of the n-th layer of a round
  function automatic int layer_first_read(int n);
    int c;
    c = FIRST_READ;
    for (int m = 0; m < n; m++) c += lay_len[m%LAYERS];
    return c;
  endfunction

  // stop_cycle is the first cycle with i_stop high, 0 for none
  function automatic void decode(int limit, int alpha, int stop_cycle);
    int f;
    int run;
    f = (alpha == 0) ? 8 : alpha;
    for (int m = 0; m < 16; m++) scale_table[m] = (m * f + 4) / 8;
    for (int l = 0; l < LAYERS; l++) committed[l] = 0;
    run = 0;
    res_converged_at = -1;
    res_layers = 0;
    res_edges = 0;
    for (int n = 0;; n++) begin
      if (n == LAYERS * limit) break;
      if (n >= 1 && stop_cycle != 0 && stop_cycle <= layer_first_read(n) - 3) break;
      if (res_converged_at >= 0 && n > res_converged_at + 1) break;
      if (process_layer(n % LAYERS)) begin
        if (run < LAYERS) run++;
      end else begin
        run = 0;
      end
      if (run == LAYERS && res_converged_at < 0) res_converged_at = n;
      res_layers++;
      res_edges += lay_len[n%LAYERS];
    end
    res_iterations = (res_layers + LAYERS - 1) / LAYERS;
    output_pass();
  endfunction

  function automatic void output_pass();
    res_changed = 0;
    for (int j = 0; j < COLUMNS; j++) begin
      for (int n = 0; n < Z; n++) begin
        int b;
        int e;
        b = 256 * j + n;
        e = 0;
        for (int c = 0; c < col_deg[j]; c++) begin
          e += msg(col_layer[j][c], j, (n - col_shift[j][c] + 256) % 256);
        end
        out_hard[b] = decide(chv(b) + e, ch_hard[b]);
        out_extr[b] = (e > 7) ? 7 : ((e < -7) ? -7 : e);
        if (out_hard[b] != ch_hard[b]) res_changed++;
      end
    end
    res_syndrome_zero = (syndrome_weight(out_hard) == 0);
  endfunction

endpackage
