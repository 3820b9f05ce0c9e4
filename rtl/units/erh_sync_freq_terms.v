module erh_sync_freq_terms (
    clk,
    rst_n,
    qt_clear,
    qt_enable,
    qt_valid,
    qt_pilot,
    qt_index,
    qt_i,
    qt_q,
    qt_term_valid,
    qt_term_addr,
    qt_term_odd,
    qt_term_i,
    qt_term_q
);

  // the shared include file defines more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  `include "erh_sync.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire qt_clear;
  input wire qt_enable;
  input wire qt_valid;
  input wire qt_pilot;
  input wire [ERH_SYNC_PILOT_INDEX_WIDTH-1:0] qt_index;
  input wire [ERH_SYM_WIDTH-1:0] qt_i;
  input wire [ERH_SYM_WIDTH-1:0] qt_q;
  output reg qt_term_valid;
  output reg [ERH_SYNC_TERM_ADDR_WIDTH-1:0] qt_term_addr;
  output reg qt_term_odd;
  output reg [ERH_SYNC_TERM_WIDTH-1:0] qt_term_i;
  output reg [ERH_SYNC_TERM_WIDTH-1:0] qt_term_q;

  localparam ZW = ERH_SYM_WIDTH;
  localparam TW = ERH_SYNC_TERM_WIDTH;
  localparam SQUARE_SHIFT = 7;
  localparam FOURTH_SHIFT = 16;
  localparam SUM_WIDTH = 2 * TW + 5;
  localparam [2:0] LAST_BLOCK = 3'd4;

  function [TW-1:0] qt_clamp_square;
    input signed [2*ZW+1:0] value;
    reg signed [2*ZW+1:0] shifted;
    begin
      shifted = value >>> SQUARE_SHIFT;
      if (shifted[2*ZW+1:TW-1] == {(2 * ZW + 3 - TW) {shifted[2*ZW+1]}}) begin
        qt_clamp_square = shifted[TW-1:0];
      end else begin
        qt_clamp_square = {shifted[2*ZW+1], {(TW - 1) {!shifted[2*ZW+1]}}};
      end
    end
  endfunction

  function [TW-1:0] qt_clamp_fourth;
    input signed [SUM_WIDTH-1:0] value;
    reg signed [SUM_WIDTH-1:0] shifted;
    begin
      shifted = value >>> FOURTH_SHIFT;
      if (shifted[SUM_WIDTH-1:TW-1] == {(SUM_WIDTH - TW + 1) {shifted[SUM_WIDTH-1]}}) begin
        qt_clamp_fourth = shifted[TW-1:0];
      end else begin
        qt_clamp_fourth = {shifted[SUM_WIDTH-1], {(TW - 1) {!shifted[SUM_WIDTH-1]}}};
      end
    end
  endfunction

  // payload position inside the period and the block it precedes
  reg  [7:0] qt_position;
  reg  [2:0] qt_block;
  wire       qt_take;

  assign qt_take = qt_valid && !qt_pilot && qt_enable && (qt_block != LAST_BLOCK);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qt_position <= 8'd0;
      qt_block <= 3'd0;
    end else if (qt_clear) begin
      qt_position <= 8'd0;
      qt_block <= 3'd0;
    end else if (qt_valid && qt_pilot && (qt_index == 3'd7)) begin
      qt_position <= 8'd0;
      if (qt_block != LAST_BLOCK) begin
        qt_block <= qt_block + 3'd1;
      end
    end else if (qt_take) begin
      qt_position <= qt_position + 8'd1;
    end
  end

  // square
  reg                    qt_valid_s1;
  reg                    qt_close_s1;
  reg         [     5:0] qt_addr_s1;
  reg                    qt_odd_s1;
  reg signed  [    ZW:0] qt_sum_s1;
  reg signed  [    ZW:0] qt_diff_s1;
  reg signed  [  ZW-1:0] qt_i_s1;
  reg signed  [  ZW-1:0] qt_q_s1;
  reg                    qt_valid_s2;
  reg                    qt_close_s2;
  reg         [     5:0] qt_addr_s2;
  reg                    qt_odd_s2;
  reg signed  [2*ZW+1:0] qt_square_re_s2;
  reg signed  [2*ZW+1:0] qt_square_im_s2;
  reg                    qt_valid_s3;
  reg                    qt_close_s3;
  reg         [     5:0] qt_addr_s3;
  reg                    qt_odd_s3;
  reg signed  [  TW-1:0] qt_u_s3;
  reg signed  [  TW-1:0] qt_v_s3;

  wire signed [2*ZW-1:0] qt_cross_s1;

  assign qt_cross_s1 = qt_i_s1 * qt_q_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qt_valid_s1 <= 1'b0;
      qt_valid_s2 <= 1'b0;
      qt_valid_s3 <= 1'b0;
    end else begin
      qt_valid_s1 <= qt_take;
      qt_valid_s2 <= qt_valid_s1;
      qt_valid_s3 <= qt_valid_s2;
    end
  end

  always @(posedge clk) begin
    qt_close_s1 <= (qt_position[2:0] == 3'd7);
    qt_addr_s1 <= {qt_block[1:0], qt_position[7:4]};
    qt_odd_s1 <= qt_position[3];
    qt_sum_s1 <= $signed({qt_i[ZW-1], qt_i}) + $signed({qt_q[ZW-1], qt_q});
    qt_diff_s1 <= $signed({qt_i[ZW-1], qt_i}) - $signed({qt_q[ZW-1], qt_q});
    qt_i_s1 <= qt_i;
    qt_q_s1 <= qt_q;

    qt_close_s2 <= qt_close_s1;
    qt_addr_s2 <= qt_addr_s1;
    qt_odd_s2 <= qt_odd_s1;
    qt_square_re_s2 <= qt_sum_s1 * qt_diff_s1;
    qt_square_im_s2 <= {qt_cross_s1[2*ZW-1], qt_cross_s1, 1'b0};

    qt_close_s3 <= qt_close_s2;
    qt_addr_s3 <= qt_addr_s2;
    qt_odd_s3 <= qt_odd_s2;
    qt_u_s3 <= qt_clamp_square(qt_square_re_s2);
    qt_v_s3 <= qt_clamp_square(qt_square_im_s2);
  end

  // fourth power
  reg                    qt_valid_s4;
  reg                    qt_close_s4;
  reg         [     5:0] qt_addr_s4;
  reg                    qt_odd_s4;
  reg signed  [    TW:0] qt_sum_s4;
  reg signed  [    TW:0] qt_diff_s4;
  reg signed  [  TW-1:0] qt_u_s4;
  reg signed  [  TW-1:0] qt_v_s4;
  reg                    qt_valid_s5;
  reg                    qt_close_s5;
  reg         [     5:0] qt_addr_s5;
  reg                    qt_odd_s5;
  reg signed  [2*TW+1:0] qt_fourth_re_s5;
  reg signed  [2*TW+1:0] qt_fourth_im_s5;

  wire signed [2*TW-1:0] qt_cross_s4;

  assign qt_cross_s4 = qt_u_s4 * qt_v_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qt_valid_s4 <= 1'b0;
      qt_valid_s5 <= 1'b0;
    end else begin
      qt_valid_s4 <= qt_valid_s3;
      qt_valid_s5 <= qt_valid_s4;
    end
  end

  always @(posedge clk) begin
    qt_close_s4 <= qt_close_s3;
    qt_addr_s4 <= qt_addr_s3;
    qt_odd_s4 <= qt_odd_s3;
    qt_sum_s4 <= $signed({qt_u_s3[TW-1], qt_u_s3}) + $signed({qt_v_s3[TW-1], qt_v_s3});
    qt_diff_s4 <= $signed({qt_u_s3[TW-1], qt_u_s3}) - $signed({qt_v_s3[TW-1], qt_v_s3});
    qt_u_s4 <= qt_u_s3;
    qt_v_s4 <= qt_v_s3;

    qt_close_s5 <= qt_close_s4;
    qt_addr_s5 <= qt_addr_s4;
    qt_odd_s5 <= qt_odd_s4;
    qt_fourth_re_s5 <= qt_sum_s4 * qt_diff_s4;
    qt_fourth_im_s5 <= {qt_cross_s4[2*TW-1], qt_cross_s4, 1'b0};
  end

  // sums of eight
  reg signed  [SUM_WIDTH-1:0] qt_acc_re;
  reg signed  [SUM_WIDTH-1:0] qt_acc_im;
  wire signed [SUM_WIDTH-1:0] qt_acc_re_next;
  wire signed [SUM_WIDTH-1:0] qt_acc_im_next;

  assign qt_acc_re_next = qt_acc_re + {{3{qt_fourth_re_s5[2*TW+1]}}, qt_fourth_re_s5};
  assign qt_acc_im_next = qt_acc_im + {{3{qt_fourth_im_s5[2*TW+1]}}, qt_fourth_im_s5};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qt_acc_re <= {SUM_WIDTH{1'b0}};
      qt_acc_im <= {SUM_WIDTH{1'b0}};
      qt_term_valid <= 1'b0;
      qt_term_addr <= 6'd0;
      qt_term_odd <= 1'b0;
      qt_term_i <= {TW{1'b0}};
      qt_term_q <= {TW{1'b0}};
    end else begin
      qt_term_valid <= 1'b0;
      if (qt_clear) begin
        qt_acc_re <= {SUM_WIDTH{1'b0}};
        qt_acc_im <= {SUM_WIDTH{1'b0}};
      end else if (qt_valid_s5) begin
        if (qt_close_s5) begin
          qt_acc_re <= {SUM_WIDTH{1'b0}};
          qt_acc_im <= {SUM_WIDTH{1'b0}};
          qt_term_valid <= 1'b1;
          qt_term_addr <= qt_addr_s5;
          qt_term_odd <= qt_odd_s5;
          qt_term_i <= qt_clamp_fourth(qt_acc_re_next);
          qt_term_q <= qt_clamp_fourth(qt_acc_im_next);
        end else begin
          qt_acc_re <= qt_acc_re_next;
          qt_acc_im <= qt_acc_im_next;
        end
      end
    end
  end

endmodule
