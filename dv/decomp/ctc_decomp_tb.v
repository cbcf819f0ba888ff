`include "ctc_defs.vh"

// the decompressor and the locator side by side, each driven on its own
module ctc_decomp_tb #(
    parameter TAG_W = 16
) (
    input                             clk,
    input                             rst_n,
    input                             s_valid,
    output                            s_ready,
    input  [  `CTC_DECOMP_KIND_W-1:0] s_kind,
    input  [                     1:0] s_sector,
    input  [                     3:0] s_code,
    input  [`CTC_DECOMP_HEADER_W-1:0] s_header,
    input  [        `CTC_TEXEL_W-1:0] s_clear,
    input  [`CTC_DECOMP_WINDOW_W-1:0] s_window,
    input  [               TAG_W-1:0] s_tag,
    output                            m_valid,
    input                             m_ready,
    output [       `CTC_SECTOR_W-1:0] m_data,
    output                            m_error,
    output [               TAG_W-1:0] m_tag,
    input  [  `CTC_DECOMP_KIND_W-1:0] locate_kind,
    input  [                     1:0] locate_sector,
    input  [                     3:0] locate_code,
    input  [                    15:0] locate_widths,
    output [                     2:0] locate_first_beat,
    output [                     2:0] locate_last_beat,
    output                            locate_error
);

  ctc_decomp #(
      .TAG_W(TAG_W)
  ) u_decomp (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (s_valid),
      .s_ready (s_ready),
      .s_kind  (s_kind),
      .s_sector(s_sector),
      .s_code  (s_code),
      .s_header(s_header),
      .s_clear (s_clear),
      .s_window(s_window),
      .s_tag   (s_tag),
      .m_valid (m_valid),
      .m_ready (m_ready),
      .m_data  (m_data),
      .m_error (m_error),
      .m_tag   (m_tag)
  );

  ctc_decomp_locate u_locate (
      .kind      (locate_kind),
      .sector    (locate_sector),
      .code      (locate_code),
      .widths    (locate_widths),
      .first_beat(locate_first_beat),
      .last_beat (locate_last_beat),
      .error     (locate_error)
  );

endmodule
