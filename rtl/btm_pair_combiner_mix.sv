module btm_pair_combiner_mix
  import btm_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_ni,
    input  logic                           run_i,
    input  logic                           c4_valid_i,
    input  logic            [ChannelW-1:0] c4_channel_i,
    input  logic                           c4_generation_i,
    input  tick_tag_t                      c4_tag_i,
    input  logic                           c4_settling_i,
    input  pair_source_e                   c4_source_i,
    input  sample_t                        c4_direct_i,
    input  sample_flags_t                  c4_flags_i,
    input  sample_t                        c4_origin_i,
    input  logic            [   SampleW:0] c4_delta_i,
    input  logic            [        15:0] c4_weight_i,
    output logic                           c5_valid_o,
    output logic                           c6_valid_o,
    output logic                           out_push_o,
    output channel_sample_t                out_data_o
);

  localparam int unsigned WideW = SampleW + 1;
  localparam int unsigned PartW = WideW + 8;
  localparam int unsigned LowW = 18;
  localparam int unsigned PartLowW = PartW - 16;
  localparam int unsigned PartHighW = PartW - 8;
  localparam int unsigned MixW = SampleW + 2;

  typedef struct packed {
    logic [ChannelW-1:0] channel;
    logic                generation;
    tick_tag_t           tag;
  } pair_info_t;

  pair_info_t                    c4_info;
  logic signed   [    PartW-1:0] c4_delta_wide;
  logic signed   [    PartW-1:0] c4_weight_low;
  logic signed   [    PartW-1:0] c4_weight_high;
  logic          [    PartW-1:0] c4_part_low;
  logic          [    PartW-1:0] c4_part_high;

  logic                          c5_valid_q;
  pair_info_t                    c5_info_q;
  pair_status_t                  c5_status_q;
  sample_t                       c5_direct_q;
  sample_flags_t                 c5_flags_q;
  sample_t                       c5_origin_q;
  logic          [    PartW-1:0] c5_part_low_q;
  logic          [    PartW-1:0] c5_part_high_q;
  logic          [     LowW-1:0] c5_low;
  logic                          unused_low;

  logic                          c6_valid_q;
  pair_info_t                    c6_info_q;
  pair_status_t                  c6_status_q;
  sample_t                       c6_direct_q;
  sample_flags_t                 c6_flags_q;
  sample_t                       c6_origin_q;
  logic          [ PartLowW-1:0] c6_part_low_q;
  logic          [PartHighW-1:0] c6_part_high_q;
  logic          [          1:0] c6_carry_q;
  logic          [     MixW-1:0] c6_mix;
  logic                          unused_mix;

  assign c4_info.channel = c4_channel_i;
  assign c4_info.generation = c4_generation_i;
  assign c4_info.tag = c4_tag_i;

  // c4: crossfade product in two byte slices of the weight
  assign c4_delta_wide = PartW'($signed(c4_delta_i));
  assign c4_weight_low = PartW'(c4_weight_i[7:0]);
  assign c4_weight_high = PartW'(c4_weight_i[15:8]);
  assign c4_part_low = c4_delta_wide * c4_weight_low;
  assign c4_part_high = c4_delta_wide * c4_weight_high;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      c5_valid_q <= 1'b0;
      c6_valid_q <= 1'b0;
    end else begin
      c5_valid_q <= c4_valid_i & run_i;
      c6_valid_q <= c5_valid_q & run_i;
    end
  end

  always_ff @(posedge clk) begin
    if (c4_valid_i) begin
      c5_info_q                 <= c4_info;
      c5_status_q.pair_settling <= c4_settling_i;
      c5_status_q.source        <= c4_source_i;
      c5_direct_q               <= c4_direct_i;
      c5_flags_q                <= c4_flags_i;
      c5_origin_q               <= c4_origin_i;
      c5_part_low_q             <= c4_part_low;
      c5_part_high_q            <= c4_part_high;
    end
  end

  // c5: low sixteen bits of the product with the rounding half
  assign c5_low = LowW'(c5_part_low_q[15:0]) + LowW'({c5_part_high_q[7:0], 8'h00}) +
      LowW'(17'h0_8000);
  assign unused_low = ^c5_low[15:0];

  always_ff @(posedge clk) begin
    if (c5_valid_q) begin
      c6_info_q      <= c5_info_q;
      c6_status_q    <= c5_status_q;
      c6_direct_q    <= c5_direct_q;
      c6_flags_q     <= c5_flags_q;
      c6_origin_q    <= c5_origin_q;
      c6_part_low_q  <= c5_part_low_q[PartW-1:16];
      c6_part_high_q <= c5_part_high_q[PartW-1:8];
      c6_carry_q     <= c5_low[LowW-1:16];
    end
  end

  // c6: origin plus the rounded product, always between the origin and the average
  assign c6_mix = MixW'($signed(
      c6_origin_q
  )) + MixW'($signed(
      c6_part_low_q
  )) + MixW'($signed(
      c6_part_high_q
  )) + MixW'(c6_carry_q);

  assign unused_mix = ^c6_mix[MixW-1:SampleW];
  assign out_push_o = c6_valid_q & run_i;

  always_comb begin
    out_data_o = '0;
    out_data_o.channel = c6_info_q.channel;
    out_data_o.sample = (c6_status_q.source == SourceCrossfade) ? c6_mix[SampleW-1:0] : c6_direct_q;
    out_data_o.flags = c6_flags_q;
    out_data_o.pair = c6_status_q;
    out_data_o.generation = c6_info_q.generation;
    out_data_o.tag = c6_info_q.tag;
  end

  assign c5_valid_o = c5_valid_q;
  assign c6_valid_o = c6_valid_q;

endmodule
