// =============================================================================
// mub_sts_aes.sv : iterative AES-128 encryption core
// =============================================================================

module mub_sts_aes (
    input logic i_clk,
    input logic i_rst_n,

    // Drops the block in flight
    input logic i_clear,

    // Block in, key and block read in the start clock only
    input  logic         i_start,
    output logic         o_ready,
    input  logic [127:0] i_key,
    input  logic [127:0] i_block,

    // Result, held until the next one
    output logic         o_done,
    output logic [127:0] o_block
);

  // ===========================================================================
  // Byte helpers, byte 0 in bits 127:120
  // ===========================================================================
  localparam int ROUNDS = 10;

  function automatic logic [7:0] xtime(input logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

  function automatic logic [127:0] shift_rows(input logic [127:0] state);
    logic [127:0] shifted;
    for (int c = 0; c < 4; c++) begin
      for (int r = 0; r < 4; r++) begin
        shifted[127-8*(r+4*c)-:8] = state[127-8*(r+4*((c+r)%4))-:8];
      end
    end
    return shifted;
  endfunction

  function automatic logic [31:0] mix_column(input logic [31:0] column);
    logic [3:0][7:0] a;
    logic [3:0][7:0] b;
    logic      [7:0] total;
    // Row 0 sits in a[3], so the row below a[r] is a[r-1]
    a     = column;
    total = a[0] ^ a[1] ^ a[2] ^ a[3];
    for (int r = 0; r < 4; r++) begin
      b[r] = a[r] ^ total ^ xtime(a[r] ^ a[(r+3)%4]);
    end
    return b;
  endfunction

  // ===========================================================================
  // Round control
  // ===========================================================================
  logic [  3:0] round_r;
  logic [  3:0] round_nxt;
  logic         accept;
  logic         last_round;

  assign last_round = (round_r == 4'(ROUNDS));
  assign o_ready    = (round_r == '0) || last_round;
  assign accept     = i_start && o_ready && !i_clear;

  always_comb begin
    round_nxt = round_r;
    if (i_clear) begin
      round_nxt = '0;
    end else if (accept) begin
      round_nxt = 4'd1;
    end else if (last_round) begin
      round_nxt = '0;
    end else if (round_r != '0) begin
      round_nxt = round_r + 4'd1;
    end
  end

  // ===========================================================================
  // Round keys
  // ===========================================================================
  // The next round key is made one clock ahead from the registered one, so the
  // data path starts every round from a flop.
  logic [127:0] rkey_r;
  logic [127:0] rkey_nxt;
  logic [  7:0] rcon_r;
  logic [  7:0] rcon_nxt;
  logic [127:0] expand_in;
  logic [  7:0] expand_rcon;
  logic [ 31:0] rot_word;
  logic [ 31:0] sub_word;
  logic [ 31:0] temp_word;

  assign expand_in   = accept ? i_key : rkey_r;
  assign expand_rcon = accept ? 8'h01 : rcon_r;
  assign rot_word    = {expand_in[23:0], expand_in[31:24]};

  for (genvar i = 0; i < 4; i++) begin : g_key_sbox
    mub_sts_sbox u_sbox (
        .i_byte(rot_word[8*i+:8]),
        .o_byte(sub_word[8*i+:8])
    );
  end

  assign temp_word = sub_word ^ {expand_rcon, 24'h0};

  always_comb begin
    rkey_nxt[127:96] = expand_in[127:96] ^ temp_word;
    rkey_nxt[95:64]  = expand_in[95:64] ^ expand_in[127:96] ^ temp_word;
    rkey_nxt[63:32]  = expand_in[63:32] ^ expand_in[95:64] ^ expand_in[127:96] ^ temp_word;
    rkey_nxt[31:0]   = expand_in[31:0] ^ expand_in[63:32] ^ expand_in[95:64] ^
        expand_in[127:96] ^ temp_word;
  end

  assign rcon_nxt = accept ? 8'h02 : xtime(rcon_r);

  // ===========================================================================
  // Data path
  // ===========================================================================
  logic [127:0] state_r;
  logic [127:0] state_nxt;
  logic [127:0] sub_bytes;
  logic [127:0] shifted;
  logic [127:0] mixed;

  for (genvar i = 0; i < 16; i++) begin : g_sbox
    mub_sts_sbox u_sbox (
        .i_byte(state_r[8*i+:8]),
        .o_byte(sub_bytes[8*i+:8])
    );
  end

  assign shifted = shift_rows(sub_bytes);

  for (genvar c = 0; c < 4; c++) begin : g_mix
    assign mixed[32*c+:32] = mix_column(shifted[32*c+:32]);
  end

  assign state_nxt = accept ? (i_block ^ i_key) : (mixed ^ rkey_r);

  // ===========================================================================
  // Registers
  // ===========================================================================
  logic [127:0] result_r;
  logic         done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      round_r <= '0;
      done_r  <= 1'b0;
    end else begin
      round_r <= round_nxt;
      done_r  <= last_round && !i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept || (round_r != '0)) begin
      state_r <= state_nxt;
      rkey_r  <= rkey_nxt;
      rcon_r  <= rcon_nxt;
    end
    if (last_round && !i_clear) begin
      result_r <= shifted ^ rkey_r;
    end
  end

  assign o_done  = done_r;
  assign o_block = result_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_start_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start && !i_clear |-> o_ready);

  a_round_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) round_r <= 4'(ROUNDS));

  a_done_after_rounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) accept |-> ##(ROUNDS + 1) o_done);

  a_done_one_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);
`endif

endmodule
