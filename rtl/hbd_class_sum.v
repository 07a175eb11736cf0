// Per-class sums of one slot's leaves across the lanes, two cycles.
module hbd_class_sum #(
    parameter PIXEL_W  = 16,
    parameter TILE_MAX = 512,
    parameter LANES    = 16,
    parameter TREES    = 256,
    parameter DEPTH    = 6
) (
    clk,
    cs_leaf,
    cs_class,
    cs_sum
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hbd_params.vh"  // shared definitions, most of them unused here
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PART_W = LEAF_W + 2;  // four leaves
  localparam integer SUM_W = LEAF_W + LANE_W;

  input clk;
  input [LANES*LEAF_W-1:0] cs_leaf;
  input [LANES*CLASS_W-1:0] cs_class;
  output [CLASSES*SUM_W-1:0] cs_sum;

  function [PART_W-1:0] leaf_of;
    input [LEAF_W-1:0] leaf;
    input [CLASS_W-1:0] leaf_class;
    input [CLASS_W-1:0] wanted;
    begin
      if (leaf_class == wanted) begin
        leaf_of = {{(PART_W - LEAF_W) {leaf[LEAF_W-1]}}, leaf};
      end else begin
        leaf_of = {PART_W{1'b0}};
      end
    end
  endfunction

  function [SUM_W-1:0] widen;
    input [PART_W-1:0] part;
    begin
      widen = {{(SUM_W - PART_W + 1) {part[PART_W-1]}}, part[PART_W-2:0]};
    end
  endfunction

  // S1 GROUPS OF FOUR LANES
  reg [PART_W-1:0] cs_part_s1[0:CLASSES*GROUPS-1];

  genvar cls;
  genvar lane;
  genvar group;
  generate
    for (cls = 0; cls < CLASSES; cls = cls + 1) begin : g_class
      localparam integer CLASS_INT = cls;
      localparam [CLASS_W-1:0] CLASS_ID = CLASS_INT[CLASS_W-1:0];

      wire [LANES*PART_W-1:0] masked;

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        assign masked[lane*PART_W+:PART_W] = leaf_of(
            cs_leaf[lane*LEAF_W+:LEAF_W], cs_class[lane*CLASS_W+:CLASS_W], CLASS_ID
        );
      end

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        wire [PART_W-1:0] low = masked[(4*group)*PART_W+:PART_W] +
            masked[(4*group+1)*PART_W+:PART_W];
        wire [PART_W-1:0] high = masked[(4*group+2)*PART_W+:PART_W] +
            masked[(4*group+3)*PART_W+:PART_W];

        always @(posedge clk) begin
          cs_part_s1[cls*GROUPS+group] <= low + high;
        end
      end
    end
  endgenerate

  // S2 UP TO FOUR GROUPS
  reg [SUM_W-1:0] cs_sum_s2[0:CLASSES-1];

  integer sum_cls;
  generate
    if (GROUPS == 1) begin : g_one
      always @(posedge clk) begin
        for (sum_cls = 0; sum_cls < CLASSES; sum_cls = sum_cls + 1) begin
          cs_sum_s2[sum_cls] <= widen(cs_part_s1[sum_cls]);
        end
      end
    end else if (GROUPS == 2) begin : g_two
      always @(posedge clk) begin
        for (sum_cls = 0; sum_cls < CLASSES; sum_cls = sum_cls + 1) begin
          cs_sum_s2[sum_cls] <= widen(cs_part_s1[2*sum_cls]) + widen(cs_part_s1[2*sum_cls+1]);
        end
      end
    end else begin : g_four
      always @(posedge clk) begin
        for (sum_cls = 0; sum_cls < CLASSES; sum_cls = sum_cls + 1) begin
          cs_sum_s2[sum_cls] <= (widen(cs_part_s1[4*sum_cls]) + widen(cs_part_s1[4*sum_cls+1])) +
              (widen(cs_part_s1[4*sum_cls+2]) + widen(cs_part_s1[4*sum_cls+3]));
        end
      end
    end
  endgenerate

  genvar out;
  generate
    for (out = 0; out < CLASSES; out = out + 1) begin : g_out
      assign cs_sum[out*SUM_W+:SUM_W] = cs_sum_s2[out];
    end
  endgenerate

endmodule
