// =============================================================================
// mub_host_seq_sva.sv : sequencer proof properties as concurrent SVA
// =============================================================================

module mub_host_seq_sva
  import mub_pkg::*;
  import mub_reg_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input mub_host_cmd_s        i_cmd,
    input mub_cfg_s             i_cfg,
    input mub_acq_evt_s         i_acq_evt,
    input logic                 o_acquired,
    input logic                 o_frame_busy,
    input mub_seq_state_e       state_r,
    input logic           [7:0] frame_gen_r,
    input mub_rx_cmd_s          o_rx_cmd,
    input mub_tx_cmd_s          o_tx_cmd
);

  f_abort_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd.abort_all |=> (state_r == SEQ_IDLE || state_r == SEQ_REARM) && o_rx_cmd.abort && !o_tx_cmd.start);

  f_rearm_listen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SEQ_REARM) && (i_cmd == '0) |=> (state_r == SEQ_LISTEN) && o_rx_cmd.arm);

  f_tx_generation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SEQ_TX_WAIT || state_r == SEQ_TX_SEND) |-> frame_gen_r == i_cfg.gen);

  f_acquired_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_acquired |-> o_rx_cmd.arm);

  f_late_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_acq_evt.acquired && !o_rx_cmd.arm |=> o_rx_cmd.abort);

  f_late_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_acq_evt.acquired && (state_r == SEQ_IDLE) && (i_cmd == '0)
    |=> (state_r == SEQ_IDLE) && !o_rx_cmd.arm && !o_frame_busy);

endmodule
