// ============================================================================
// sbr_cover_ingress.sv : FP8 framing and row credit cover points
// ============================================================================

module sbr_cover_ingress
  import sbr_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input logic   checked_valid,
    input logic   checked_pass,
    input drop_e  checked_drop,
    input dtype_e checked_dtype,
    input logic   payload_held,
    input logic   row_valid,
    input logic   row_ready,
    input logic   row_last,
    input logic   row_pad,
    input logic   row_high,
    input logic   entry_single_end
);

  // Checked headers
  logic accepted;
  logic fp8_header;

  assign accepted   = checked_valid && checked_pass;
  assign fp8_header = (checked_dtype == DT_FP8_E4M3) || (checked_dtype == DT_FP8_E5M2);

  c_fp8_e4m3_accepted :
  cover property (@(posedge clk) disable iff (!rst_n) accepted && (checked_dtype == DT_FP8_E4M3));
  c_fp8_e5m2_accepted :
  cover property (@(posedge clk) disable iff (!rst_n) accepted && (checked_dtype == DT_FP8_E5M2));
  c_fp8_bad_length :
  cover property (@(posedge clk) disable iff (!rst_n)
      checked_valid && fp8_header && (checked_drop == DROP_BAD_LENGTH));

  // Row port
  logic row_take;

  assign row_take = row_valid && row_ready;

  // The high row of a padded beat exists only for FP8
  c_fp8_pad_beat :
  cover property (@(posedge clk) disable iff (!rst_n) row_take && row_high && row_pad);
  c_fp8_odd_last_row :
  cover property (@(posedge clk) disable iff (!rst_n)
      row_take && row_last && entry_single_end && !row_high);

  // Admission
  c_beat_held_for_row_credits :
  cover property (@(posedge clk) disable iff (!rst_n) payload_held);

endmodule

bind sbr_ingress sbr_cover_ingress u_cover_ingress (
    .clk             (clk),
    .rst_n           (rst_n),
    .checked_valid   (checked_valid),
    .checked_pass    (checked_pass),
    .checked_drop    (checked_drop),
    .checked_dtype   (checked_hdr.dtype),
    .payload_held    (s_axis_tvalid && (state == BEAT_PAYLOAD) && !payload_open && !skip_payload),
    .row_valid       (row_valid),
    .row_ready       (row_ready),
    .row_last        (row_last),
    .row_pad         (row_pad),
    .row_high        (row_high),
    .entry_single_end(u_rows.pay_out.single_end)
);
