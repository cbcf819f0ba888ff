`include "ctc_defs.vh"

module ctc_decomp_chk #(
    parameter TAG_W = 16
) (
    input                            clk,
    input                            rst_n,
    input                            s_valid,
    input                            s_ready,
    input [  `CTC_DECOMP_KIND_W-1:0] s_kind,
    input [                     1:0] s_sector,
    input [                     3:0] s_code,
    input [`CTC_DECOMP_HEADER_W-1:0] s_header,
    input [        `CTC_TEXEL_W-1:0] s_clear,
    input [`CTC_DECOMP_WINDOW_W-1:0] s_window,
    input [               TAG_W-1:0] s_tag,
    input                            m_valid,
    input                            m_ready,
    input [       `CTC_SECTOR_W-1:0] m_data,
    input                            m_error,
    input [               TAG_W-1:0] m_tag,
    input                            stage1_valid,
    input                            stage2_valid,
    input                            skid_valid
);

  localparam longint LATENCY = 3;
  localparam int MAX_IN_FLIGHT = 4;
  localparam int SLOTS = 8;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  wire s_fire = s_valid && s_ready;
  wire m_fire = m_valid && m_ready;
  wire [`CTC_DECOMP_KIND_W+2+4+`CTC_DECOMP_HEADER_W+`CTC_TEXEL_W+`CTC_DECOMP_WINDOW_W+TAG_W-1:0]
      s_payload = {
    s_kind, s_sector, s_code, s_header, s_clear, s_window, s_tag
  };
  wire [`CTC_SECTOR_W+1+TAG_W-1:0] m_payload = {m_data, m_error, m_tag};

  // reset
  quiet_after_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !s_ready && !m_valid);

  // input handshake
  s_valid_held :
  assert property (s_valid && !s_ready |=> s_valid);
  s_payload_stable :
  assert property (s_valid && !s_ready |=> $stable(s_payload));

  // output handshake
  m_valid_held :
  assert property (m_valid && !m_ready |=> m_valid);
  m_payload_stable :
  assert property (m_valid && !m_ready |=> $stable(m_payload));

  // sectors in flight, in order, with their entry clock and the output stalls seen before it
  int in_flight;
  int head;
  int tail;
  longint now;
  longint stalls;
  longint entry_time[SLOTS];
  longint entry_stalls[SLOTS];
  logic [TAG_W-1:0] entry_tag[SLOTS];
  logic entry_failed[SLOTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= 0;
      head <= 0;
      tail <= 0;
      now <= 0;
      stalls <= 0;
    end else begin
      now <= now + 1;
      if (m_valid && !m_ready) stalls <= stalls + 1;
      if (s_fire) begin
        entry_time[tail] <= now;
        entry_stalls[tail] <= stalls;
        entry_tag[tail] <= s_tag;
        entry_failed[tail] <= (s_kind == `CTC_DECOMP_FAILED);
        tail <= (tail + 1) % SLOTS;
      end
      if (m_fire) head <= (head + 1) % SLOTS;
      in_flight <= in_flight + (s_fire ? 1 : 0) - (m_fire ? 1 : 0);
    end
  end

  // occupancy
  no_output_without_input :
  assert property (m_valid |-> in_flight > 0);
  occupancy_bound :
  assert property (in_flight <= MAX_IN_FLIGHT);
  occupancy_matches_stages :
  assert property (in_flight == int'(stage1_valid) + int'(stage2_valid) + int'(m_valid) +
                   int'(skid_valid));
  ready_while_room :
  assert property (s_ready |-> in_flight < MAX_IN_FLIGHT);

  // order and outcome
  output_in_order :
  assert property (m_valid |-> m_tag == entry_tag[head]);
  failed_reports_error :
  assert property (m_valid && entry_failed[head] |-> m_error);

  // Every clock beyond the nominal three that a sector spends inside is paid
  // for by a clock in which the output was held, so the difference is bounded.
  latency_bound :
  assert property (m_fire |-> (now - entry_time[head]) - (stalls - entry_stalls[head]) <= LATENCY);


  // cover points
  constant_sector :
  cover property (s_fire && (s_kind == `CTC_DECOMP_CONSTANT));
  coded_sector :
  cover property (s_fire && (s_kind == `CTC_DECOMP_CODED));
  raw_sector :
  cover property (s_fire && (s_kind == `CTC_DECOMP_RAW));
  failed_sector :
  cover property (s_fire && (s_kind == `CTC_DECOMP_FAILED));
  decode_error :
  cover property (m_fire && m_error && !entry_failed[head]);

endmodule

bind ctc_decomp ctc_decomp_chk #(
    .TAG_W(TAG_W)
) u_ctc_decomp_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_valid     (s_valid),
    .s_ready     (s_ready),
    .s_kind      (s_kind),
    .s_sector    (s_sector),
    .s_code      (s_code),
    .s_header    (s_header),
    .s_clear     (s_clear),
    .s_window    (s_window),
    .s_tag       (s_tag),
    .m_valid     (m_valid),
    .m_ready     (m_ready),
    .m_data      (m_data),
    .m_error     (m_error),
    .m_tag       (m_tag),
    .stage1_valid(stage1_valid_reg),
    .stage2_valid(stage2_valid_reg),
    .skid_valid  (u_output.skid_valid_reg)
);
