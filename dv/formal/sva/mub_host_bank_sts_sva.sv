// =============================================================================
// mub_host_bank_sts_sva.sv : STS bank proof properties as concurrent SVA
// =============================================================================

module mub_host_bank_sts_sva
  import mub_pkg::*;
  import mub_reg_pkg::*;
(
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                apply,
    input logic                request,
    input mub_sts_bank_s       i_sts_shadow,
    input mub_sts_bank_s       pending_sts_r,
    input logic [   AES_W-1:0] key_r,
    input logic [   AES_W-1:0] tx_v_r,
    input logic [   AES_W-1:0] rx_v_r,
    input logic                key_loaded_r,
    input logic                tx_v_loaded_r,
    input logic                rx_v_loaded_r,
    input logic                sts_ready,
    input logic                i_tx_advance,
    input logic [         1:0] i_tx_seg,
    input logic                i_rx_advance,
    input logic [         1:0] i_rx_seg,
    input mub_cfg_s            active_r,
    input mub_sts_key_s        o_sts_tx,
    input mub_sts_key_s        o_sts_rx
);

  function automatic logic [AES_W-1:0] step(input logic [AES_W-1:0] v, input logic [1:0] seg);
    return {v[AES_W-1:STS_CTR_W], v[STS_CTR_W-1:0] + (STS_CTR_W'(16) << seg)};
  endfunction

  function automatic logic fits(input logic [AES_W-1:0] v, input logic [1:0] seg);
    return ({1'b0, v[STS_CTR_W-1:0]} + ((STS_CTR_W + 1)'(16) << seg)) <= 33'h0_FFFF_FFFF;
  endfunction

  logic load_key;
  logic load_tx;
  logic load_rx;

  assign load_key = apply && pending_sts_r.key_wr;
  assign load_tx  = apply && pending_sts_r.tx_v_wr;
  assign load_rx  = apply && pending_sts_r.rx_v_wr;

  // Flags and values of the pending bank
  f_sts_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request |=>
    pending_sts_r.key == $past(i_sts_shadow.key) && pending_sts_r.tx_v == $past(i_sts_shadow.tx_v)
      && pending_sts_r.rx_v == $past(i_sts_shadow.rx_v)
      && pending_sts_r.key_wr == $past(i_sts_shadow.key_wr || (pending_sts_r.key_wr && !apply))
      && pending_sts_r.tx_v_wr == $past(i_sts_shadow.tx_v_wr || (pending_sts_r.tx_v_wr && !apply))
      && pending_sts_r.rx_v_wr == $past(i_sts_shadow.rx_v_wr || (pending_sts_r.rx_v_wr && !apply)));

  f_sts_flags_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apply && !request |=>
    !pending_sts_r.key_wr && !pending_sts_r.tx_v_wr && !pending_sts_r.rx_v_wr);

  f_sts_flags_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !apply && !request |=>
    $stable(pending_sts_r));

  // Loads, advances and holds of the active values
  f_sts_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    key_r == $past(load_key ? pending_sts_r.key : key_r));

  f_sts_tx_v :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tx_v_r == $past(load_tx ? pending_sts_r.tx_v : i_tx_advance ? step(tx_v_r, i_tx_seg) : tx_v_r));

  f_sts_rx_v :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rx_v_r == $past(load_rx ? pending_sts_r.rx_v : i_rx_advance ? step(rx_v_r, i_rx_seg) : rx_v_r));

  // An advance never wraps its counter
  f_sts_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_tx_advance && !load_tx |=> tx_v_r[STS_CTR_W-1:0] > $past(tx_v_r[STS_CTR_W-1:0]))
    and (i_rx_advance && !load_rx |=> rx_v_r[STS_CTR_W-1:0] > $past(rx_v_r[STS_CTR_W-1:0])));

  // STS_READY counts the counter loads made with the key load or after it
  f_sts_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    {key_loaded_r, tx_v_loaded_r, rx_v_loaded_r} == $past(
      !apply ? {key_loaded_r, tx_v_loaded_r, rx_v_loaded_r} :
      pending_sts_r.key_wr ? {1'b1, pending_sts_r.tx_v_wr, pending_sts_r.rx_v_wr} :
      {key_loaded_r, tx_v_loaded_r || pending_sts_r.tx_v_wr, rx_v_loaded_r || pending_sts_r.rx_v_wr}
  ));

  f_sts_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sts_ready == (key_loaded_r && tx_v_loaded_r && rx_v_loaded_r));

  // ok is STS_READY with room for the frame's blocks
  f_sts_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sts_tx.ok == (sts_ready && fits(tx_v_r, active_r.sts_seg))
      && o_sts_rx.ok == (sts_ready && fits(rx_v_r, active_r.sts_seg))
      && o_sts_tx.key == key_r && o_sts_rx.key == key_r);

endmodule
