// =============================================================================
// mub_tb_dev_if.sv : port bundle and device-time mirror of one DUT
// =============================================================================

interface mub_tb_dev_if;

  localparam int LANES   = 3;
  localparam int CONV_W  = 6;
  localparam int GAIN_W  = 6;
  localparam int TIME_W  = 40;

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================
  logic                          clk;
  logic                          rst_n;
  longint unsigned               cycle;
  real                           clk_t0;
  real                           clk_period;

  // ===========================================================================
  // Ports
  // ===========================================================================
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic [11:0]                   paddr;
  logic [31:0]                   pwdata;
  logic [3:0]                    pstrb;
  logic [2:0]                    pprot;
  logic [31:0]                   prdata;
  logic                          pready;
  logic                          pslverr;
  logic                          irq;

  logic                          tx_tvalid;
  logic                          tx_tready;
  logic [31:0]                   tx_tdata;
  logic [3:0]                    tx_tkeep;
  logic                          tx_tlast;

  logic                          rx_tvalid;
  logic                          rx_tready;
  logic [31:0]                   rx_tdata;
  logic [3:0]                    rx_tkeep;
  logic                          rx_tlast;
  logic                          rx_tuser;

  logic [LANES-1:0][CONV_W-1:0]  adc_re;
  logic [LANES-1:0][CONV_W-1:0]  adc_im;
  logic [LANES-1:0]              dac_valid;
  logic [LANES-1:0][CONV_W-1:0]  dac_re;
  logic [LANES-1:0][CONV_W-1:0]  dac_im;
  logic [GAIN_W-1:0]             gain;
  logic                          ant_sel;
  logic                          rf_tx_en;
  logic                          rf_rx_en;

  // ===========================================================================
  // Device-time mirror
  // ===========================================================================
  // dev_time is the device time of the clock that ends at the next rising
  // edge, so a process woken by that edge reads the time of the port values
  // it samples there. CMD.TIME_LOAD in access clock a sets the time of clock
  // a + 1 to TIME_LOAD with bits 5:0 cleared.
  logic [TIME_W-1:0]             dev_time;
  logic [31:0]                   load_lo;
  logic [7:0]                    load_hi;
  logic                          access_write;

  assign access_write = psel && penable && pready && pwrite;

  always @(posedge clk) begin
    if (!rst_n) begin
      dev_time <= '0;
      load_lo  <= '0;
      load_hi  <= '0;
    end else begin
      dev_time <= dev_time + TIME_W'(192);
      if (access_write && paddr[11:2] == mub_tb_regs_pkg::REG_TIME_LOAD_LO[11:2]) begin
        for (int b = 0; b < 4; b++) if (pstrb[b]) load_lo[8*b+:8] <= pwdata[8*b+:8];
      end
      if (access_write && paddr[11:2] == mub_tb_regs_pkg::REG_TIME_LOAD_HI[11:2] && pstrb[0])
        load_hi <= pwdata[7:0];
      if (access_write && paddr[11:2] == mub_tb_regs_pkg::REG_CMD[11:2] && pstrb[2]
          && pwdata[mub_tb_regs_pkg::CMD_TIME_LOAD])
        dev_time <= {load_hi, load_lo[31:6], 6'd0};
    end
  end

  // ideal instant of rising edge n, in ns
  function automatic real edge_time(longint unsigned n);
    return clk_t0 + real'(n) * clk_period;
  endfunction

endinterface
