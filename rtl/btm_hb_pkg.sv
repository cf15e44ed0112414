package btm_hb_pkg;
  import btm_pkg::*;

  // stages: 0 to 4 are H1 to H5, 5 is H6
  localparam int unsigned LocalStages = 5;
  localparam int unsigned NumStages = LocalStages + 1;
  localparam int unsigned StageW = 3;
  localparam logic [StageW-1:0] StageH6 = 3'd5;

  // symmetric pairs per coefficient set
  localparam int unsigned HbPairs = (btm_coef_pkg::HbTaps + 1) / 4;
  localparam int unsigned H6Pairs = (btm_coef_pkg::H6Taps + 1) / 4;
  localparam int unsigned HbLine1 = 2 * HbPairs - 1;
  localparam int unsigned H6Line1 = 2 * H6Pairs - 1;

  // arithmetic
  localparam int unsigned PairW = SampleW + 1;
  localparam int unsigned AccW = 32;
  localparam int unsigned GuardBits = 6;
  localparam int unsigned CsdW = 32;
  localparam int unsigned CsaLevelsPerStage = 4;

  // queues
  localparam int unsigned InputDepth = 2;

  typedef enum logic [1:0] {
    DestRecirc = 2'd0,
    DestLocal  = 2'd1,
    DestGrid   = 2'd2
  } dest_e;

  // one window entry
  typedef struct packed {
    sample_flags_t   flags;
    sample_t sample;
  } entry_t;

  // ram words, line1 holds second inputs of pairs and line0 first inputs, newest at index 0
  typedef struct packed {
    entry_t [HbLine1-1:0] line1;
    entry_t [HbPairs-1:0] line0;
    logic                 half;
  } hb_window_t;

  typedef struct packed {
    entry_t [H6Line1-1:0] line1;
    entry_t [H6Pairs-1:0] line0;
    logic                 generation;
    logic                 half;
  } h6_window_t;

  // a job in a queue and at issue
  typedef struct packed {
    logic [StageW-1:0]  stage;
    logic [StreamW-1:0] stream;
    sample_t sample;
    sample_flags_t      flags;
    logic               generation;
  } job_t;

  // pre-added pairs and centre of one output, H6 layout
  typedef struct packed {
    logic [H6Pairs-1:0][PairW-1:0] pairs;
    logic [PairW-1:0]              centre;
    sample_flags_t                 flags;
    logic                          h6;
  } operand_t;

  // csd digits of a constant, non-adjacent form
  function automatic logic [CsdW-1:0] csd_pos(input longint value);
    logic [CsdW-1:0] pos;
    longint v;
    pos = '0;
    v   = value;
    for (int j = 0; j < CsdW; j++) begin
      if (v[0]) begin
        if (v[1]) begin
          v = v + 1;
        end else begin
          pos[j] = 1'b1;
          v = v - 1;
        end
      end
      v = v >>> 1;
    end
    return pos;
  endfunction

  function automatic logic [CsdW-1:0] csd_neg(input longint value);
    return csd_pos(-value);
  endfunction

  // digit masks of pair k, or of the centre when k equals the pair count
  function automatic logic [CsdW-1:0] digit_pos(input bit h6, input int unsigned k);
    if (h6) begin
      if (k < H6Pairs) return CsdW'(btm_coef_pkg::H6CsdPos[k]);
      return csd_pos(longint'(btm_coef_pkg::H6Centre));
    end
    if (k < HbPairs) return CsdW'(btm_coef_pkg::HbCsdPos[k]);
    return csd_pos(longint'(btm_coef_pkg::HbCentre));
  endfunction

  function automatic logic [CsdW-1:0] digit_neg(input bit h6, input int unsigned k);
    if (h6) begin
      if (k < H6Pairs) return CsdW'(btm_coef_pkg::H6CsdNeg[k]);
      return csd_neg(longint'(btm_coef_pkg::H6Centre));
    end
    if (k < HbPairs) return CsdW'(btm_coef_pkg::HbCsdNeg[k]);
    return csd_neg(longint'(btm_coef_pkg::HbCentre));
  endfunction

  function automatic int unsigned set_pairs(input bit h6);
    return h6 ? H6Pairs : HbPairs;
  endfunction

  function automatic int unsigned set_frac_bits(input bit h6);
    return h6 ? btm_coef_pkg::H6FracBits : btm_coef_pkg::HbFracBits;
  endfunction

  // rows in order: pairs 0 up, then the centre, each from bit 0 up, positive before negative
  typedef struct packed {
    logic [7:0] source;
    logic [7:0] shift;
    logic       negative;
  } row_t;

  function automatic int unsigned row_count(input bit h6);
    int unsigned n;
    n = 0;
    for (int unsigned k = 0; k <= set_pairs(h6); k++) begin
      n += $countones(digit_pos(h6, k)) + $countones(digit_neg(h6, k));
    end
    return n;
  endfunction

  function automatic row_t row_info(input bit h6, input int unsigned index);
    int unsigned n;
    row_t row;
    n   = 0;
    row = '0;
    for (int unsigned k = 0; k <= set_pairs(h6); k++) begin
      for (int unsigned j = 0; j < CsdW; j++) begin
        for (int unsigned s = 0; s < 2; s++) begin
          if ((s == 0) ? digit_pos(h6, k) [j] : digit_neg(h6, k) [j]) begin
            if (n == index) begin
              row.source = 8'(k);
              row.shift = 8'(j);
              row.negative = (s == 1);
            end
            n++;
          end
        end
      end
    end
    return row;
  endfunction

  // sign-extension constants, negative-row ones, rounding half and truncation estimate,
  // rounded to the kept columns
  function automatic logic [AccW-1:0] sum_constant(input bit h6);
    longint twice;
    int unsigned keep;
    logic [CsdW-1:0] pos;
    logic [CsdW-1:0] neg;
    keep  = set_frac_bits(h6) - GuardBits;
    twice = longint'(1) << set_frac_bits(h6);
    for (int unsigned k = 0; k <= set_pairs(h6); k++) begin
      pos = digit_pos(h6, k);
      neg = digit_neg(h6, k);
      for (int unsigned j = 0; j < CsdW; j++) begin
        if (pos[j] || neg[j]) begin
          twice -= longint'(1) << (PairW + j);
          if (neg[j]) twice += longint'(1) << (j + 1);
          for (int unsigned b = 0; b < PairW; b++) begin
            if (b + j < keep) twice += longint'(1) << (b + j);
          end
        end
      end
    end
    return AccW'((twice + (longint'(1) << keep)) >>> (keep + 1));
  endfunction

  // largest magnitude of a sum, in units of the kept lsb
  function automatic longint sum_bound(input bit h6);
    longint total;
    total = longint'(btm_coef_pkg::HbCentre);
    if (h6) total = longint'(btm_coef_pkg::H6Centre);
    for (int unsigned k = 0; k < set_pairs(h6); k++) begin
      if (h6) begin
        total += 2 * ((btm_coef_pkg::H6Coef[k] < 0) ? -longint'(btm_coef_pkg::H6Coef[k]) :
            longint'(btm_coef_pkg::H6Coef[k]));
      end else begin
        total += 2 * ((btm_coef_pkg::HbCoef[k] < 0) ? -longint'(btm_coef_pkg::HbCoef[k]) :
            longint'(btm_coef_pkg::HbCoef[k]));
      end
    end
    return (total << (SampleW - 1)) >>> (set_frac_bits(h6) - GuardBits);
  endfunction

  localparam int unsigned HbRows = row_count(1'b0);
  localparam int unsigned H6Rows = row_count(1'b1);
  localparam int unsigned TreeRows = ((H6Rows > HbRows) ? H6Rows : HbRows) + 1;

  function automatic int unsigned rows_after(input int unsigned rows, input int unsigned levels);
    int unsigned n;
    n = rows;
    for (int unsigned l = 0; l < levels; l++) n = 2 * (n / 3) + (n % 3);
    return n;
  endfunction

  function automatic int unsigned csa_levels(input int unsigned rows);
    int unsigned l;
    l = 0;
    while (rows_after(rows, l) > 2) l++;
    return l;
  endfunction

  localparam int unsigned TreeLevels = csa_levels(TreeRows);
  localparam int unsigned TreeStages = (TreeLevels + CsaLevelsPerStage - 1) / CsaLevelsPerStage;

  // issue to exit: read, data, window, pairs, tree, resolve
  localparam int unsigned PipeStages = 5 + TreeStages;
  localparam int unsigned InFlight = (PipeStages + 1) / 2;
  localparam int unsigned RecircDepth = InFlight + 4;
  localparam int unsigned OutDepth = InFlight + 2;

endpackage
