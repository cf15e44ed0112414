module btm_regs_coef #(
    parameter int unsigned MaxTaps = 256
) (
    input logic clk,
    input logic rst_ni,

    // host requests in the access phase, and the commit strobe
    input  logic                      commit_i,
    input  logic                      select_req_i,
    input  logic               [ 1:0] select_target_i,
    input  logic                      data_req_i,
    input  logic                      data_whole_i,
    input  logic               [31:0] data_word_i,
    input  logic                      check_req_i,
    input  logic                      crc_req_i,
    input  logic               [31:0] crc_word_i,
    input  logic               [ 1:0] bank_cfg_req_i,
    input  btm_pkg::bank_cfg_t        bank_cfg_word_i,
    input  logic               [ 1:0] bank_delay_req_i,
    output logic                      refuse_o,

    // active configuration for protection
    input logic run_i,
    input logic local_run_i,
    input logic bank_i,
    input logic previous_bank_i,
    input logic transition_i,

    output btm_pkg::bank_cfg_t          bank_cfg_o        [2],
    output logic                 [ 1:0] select_o,
    output logic                 [13:0] addr_o,
    output logic                 [31:0] crc_o,
    output logic                 [31:0] crc_actual_o,
    output logic                 [ 2:0] valid_o,
    output logic                 [ 1:0] bank_valid_next_o,
    output logic                 [ 2:0] protected_o,
    output logic                        crc_error_o,
    output logic                        coef_write_valid_o,
    output btm_pkg::coef_write_t        coef_write_o
);

  import btm_pkg::*;

  localparam logic [1:0] TargetNone = 2'd3;
  localparam logic [13:0] PrototypeWords = 14'd8192;
  localparam logic [31:0] CrcInit = 32'hffff_ffff;

  bank_cfg_t          bank_cfg_q         [2];
  logic        [ 1:0] select_q;
  logic        [13:0] addr_q;
  logic        [31:0] crc_running_q;
  logic        [31:0] crc_expected_q;
  logic        [ 2:0] valid_q;
  logic        [ 2:0] valid_d;
  logic               coef_write_valid_q;
  coef_write_t        coef_write_q;

  logic        [31:0] crc_next;
  logic        [13:0] target_words;
  logic               target_protected;
  logic               select_refuse;
  logic               data_refuse;
  logic               check_refuse;
  logic        [ 1:0] bank_cfg_refuse;
  logic               check_pass;
  logic               do_select;
  logic               do_data;
  logic               do_check;
  logic        [ 1:0] do_bank_cfg;
  logic        [ 1:0] do_bank_delay;

  // protection
  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      protected_o[bank] = (run_i & (bank_i == 1'(bank))) |
                          (transition_i & (previous_bank_i == 1'(bank)));
    end
    protected_o[CoefTargetPrototype] = run_i | local_run_i;
  end

  // words in the selected load
  always_comb begin
    target_words     = PrototypeWords;
    target_protected = 1'b0;
    if (select_q != TargetNone) target_protected = protected_o[select_q];
    if (select_q[1] == 1'b0) begin
      target_words = (bank_cfg_q[select_q[0]].mode == ModeLinear) ?
          14'(bank_cfg_q[select_q[0]].length >> 1) : 14'(bank_cfg_q[select_q[0]].length);
    end
  end

  // refused writes
  always_comb begin
    select_refuse = (select_target_i != TargetNone) && protected_o[select_target_i];
    data_refuse   = ~data_whole_i | (select_q == TargetNone) | target_protected |
                    (addr_q >= target_words);
    check_refuse = (select_q == TargetNone) | target_protected;
    for (int bank = 0; bank < 2; bank++) begin
      bank_cfg_refuse[bank] = bank_cfg_word_i.length[0] |
                              (bank_cfg_word_i.length < TapsW'(MinTaps)) |
                              (bank_cfg_word_i.length > TapsW'(MaxTaps)) | protected_o[bank];
    end
  end

  assign refuse_o = (select_req_i & select_refuse) | (data_req_i & data_refuse) |
                    (check_req_i & check_refuse) | |(bank_cfg_req_i & bank_cfg_refuse) |
                    |(bank_delay_req_i & protected_o[1:0]);

  assign do_select = commit_i & select_req_i & ~select_refuse;
  assign do_data = commit_i & data_req_i & ~data_refuse;
  assign do_check = commit_i & check_req_i & ~check_refuse;
  assign do_bank_cfg = {2{commit_i}} & bank_cfg_req_i & ~bank_cfg_refuse;
  assign do_bank_delay = {2{commit_i}} & bank_delay_req_i & ~protected_o[1:0];

  // running CRC, one word per write
  btm_regs_crc u_crc (
      .crc_i (crc_running_q),
      .data_i(data_word_i),
      .crc_o (crc_next)
  );

  assign crc_actual_o = ~crc_running_q;
  assign check_pass   = (crc_actual_o == crc_expected_q) & (addr_q == target_words);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q      <= TargetNone;
      addr_q        <= '0;
      crc_running_q <= CrcInit;
    end else if (do_select || do_data) begin
      select_q      <= do_select ? select_target_i : select_q;
      addr_q        <= do_select ? '0 : addr_q + 1'b1;
      crc_running_q <= do_select ? CrcInit : crc_next;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_expected_q <= '0;
    end else if (commit_i && crc_req_i) begin
      crc_expected_q <= crc_word_i;
    end
  end

  // a target is valid from a passing check until it is selected, written or reconfigured
  always_comb begin
    valid_d = valid_q;
    if (do_select && select_target_i != TargetNone) valid_d[select_target_i] = 1'b0;
    if (do_data) valid_d[select_q] = 1'b0;
    if (do_check) valid_d[select_q] = check_pass;
    for (int bank = 0; bank < 2; bank++) begin
      if (do_bank_cfg[bank]) valid_d[bank] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  assign bank_valid_next_o = valid_d[1:0];
  assign crc_error_o = do_check & ~check_pass;

  // bank settings
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_cfg_q[bank].mode   <= ModeLinear;
        bank_cfg_q[bank].length <= TapsW'(MinTaps);
      end else if (do_bank_cfg[bank]) begin
        bank_cfg_q[bank].mode   <= bank_cfg_word_i.mode;
        bank_cfg_q[bank].length <= bank_cfg_word_i.length;
      end
    end

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_cfg_q[bank].delay <= '0;
      end else if (do_bank_delay[bank]) begin
        bank_cfg_q[bank].delay <= bank_cfg_word_i.delay;
      end
    end
  end

  // coefficient write to the engines
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_write_valid_q <= 1'b0;
    end else begin
      coef_write_valid_q <= do_data;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_write_q <= '0;
    end else if (do_data) begin
      coef_write_q.target <= select_q;
      coef_write_q.addr   <= addr_q[CoefPortAddrW-1:0];
      coef_write_q.data   <= data_word_i[CoefW-1:0];
    end
  end

  assign bank_cfg_o         = bank_cfg_q;
  assign select_o           = select_q;
  assign addr_o             = addr_q;
  assign crc_o              = crc_expected_q;
  assign valid_o            = valid_q;
  assign coef_write_valid_o = coef_write_valid_q;
  assign coef_write_o       = coef_write_q;

endmodule
