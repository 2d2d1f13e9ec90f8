// Cover properties of the return-only arms of cw_loop_delay in cw_pkg, which line coverage cannot count.
// The meter of cw_ingress is its only caller.
module cw_ingress_cover
  import cw_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     delay_lookup,
    input cw_mode_e mode
);

  logic armed;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  default disable iff (!(rst_n & armed));

  // cw_loop_delay
  LoopDelaySoqpskTg :
  cover property (@(posedge clk) delay_lookup && mode == CW_MODE_SOQPSK_TG);

  LoopDelayPcmfm :
  cover property (@(posedge clk) delay_lookup && mode == CW_MODE_PCMFM);

  LoopDelayArtm :
  cover property (@(posedge clk) delay_lookup && mode == CW_MODE_ARTM);

  LoopDelayOther :
  cover property (@(posedge clk)
    delay_lookup && mode != CW_MODE_SOQPSK_TG && mode != CW_MODE_PCMFM && mode != CW_MODE_ARTM);

endmodule

bind cw_ingress cw_ingress_cover u_cw_ingress_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .delay_lookup(!meter_delay_seen_q || report_head.epoch_start),
    .mode        (ctrl_chan_pending_cfg.mode)
);
