=====================================
Mirabilite-UWB interface specification
=====================================

1 Ports
=======

Every port is synchronous to i_clk and sampled on its rising edge. The
ports of mub_top are listed in the following table.

==============  =====  ======  ================================================
Port            Dir    Width   Function
==============  =====  ======  ================================================
i_clk           in     1       332.8 MHz clock
i_rst_n         in     1       synchronous reset, active low
i_psel          in     1       APB4 select
i_penable       in     1       APB4 enable
i_pwrite        in     1       APB4 write
i_paddr         in     12      APB4 byte address, bits 1:0 ignored
i_pwdata        in     32      APB4 write data
i_pstrb         in     4       APB4 write strobes
i_pprot         in     3       APB4 protection, accepted and ignored
o_prdata        out    32      APB4 read data
o_pready        out    1       APB4 ready
o_pslverr       out    1       APB4 error
o_irq           out    1       interrupt, active high, level
i_tx_tvalid     in     1       transmit stream valid
o_tx_tready     out    1       transmit stream ready
i_tx_tdata      in     32      transmit stream data, octet 0 in bits 7:0
i_tx_tkeep      in     4       transmit stream octet enables
i_tx_tlast      in     1       transmit stream end of packet
o_rx_tvalid     out    1       receive stream valid
i_rx_tready     in     1       receive stream ready
o_rx_tdata      out    32      receive stream data, octet 0 in bits 7:0
o_rx_tkeep      out    4       receive stream octet enables
o_rx_tlast      out    1       receive stream end of packet
o_rx_tuser      out    1       receive stream error, on the last beat
i_adc_re        in     3 x 6   ADC in-phase samples, lane k in [k]
i_adc_im        in     3 x 6   ADC quadrature samples
o_dac_valid     out    3       DAC lane valids
o_dac_re        out    3 x 6   DAC in-phase samples, lane k in [k]
o_dac_im        out    3 x 6   DAC quadrature samples
o_gain          out    6       amplifier gain word
o_ant_sel       out    1       antenna port of the current frame
o_rf_tx_en      out    1       RF transmit enable
o_rf_rx_en      out    1       RF receive enable
==============  =====  ======  ================================================

Converter samples are 6-bit two's complement. Lane k of a clock carries
sample 3 t + k of the stream, so lane 0 is the earliest. A DAC or ADC
sample on lane k in a clock whose device time is T has the time
T + 64 k at its port.

2 Reset
=======

While i_rst_n is low and in the clock in which it rises, no port accepts
or offers a transfer: o_pready, o_tx_tready and o_rx_tvalid are low,
o_dac_valid is zero with zero samples, o_irq, o_rf_tx_en and o_rf_rx_en
are low and o_gain holds its reset value. Reset clears the device time,
all banks to their reset values, both FIFOs and every frame in progress.
The first clock after i_rst_n has been sampled high accepts an APB
access, a transmit beat and a receive handshake.

3 Transmit stream
=================

The MAC writes one packet per frame: the MAC header octets followed by
the payload octets, packed from octet 0 of the first beat. Every beat but
the last has all four i_tx_tkeep bits set. The last beat carries
i_tx_tlast and a contiguous i_tx_tkeep starting at bit 0. A frame is
started only when its whole packet is buffered. The buffer holds 2,048
octets.

A packet of more than 1,516 octets is cut on write. The port keeps
o_tx_tready high and discards the rest of the packet through its last
beat, and the packet is marked for an error at its start. The lengths are
checked against the frame's MAC header length when the frame starts, so a
commit between writing a packet and starting it is safe. A packet whose
length is below the MAC header length or above it by more than 1,500
octets is dropped at its start with an error status.

4 Receive stream
================

Every frame that reaches SFD detection leaves as exactly one packet. The
packet holds the MAC header octets and the payload octets, packed from
octet 0 of the first beat, then four trailer words starting on a new
beat. Octets that pad the last data beat have o_rx_tkeep low. Trailer
beats have o_rx_tkeep all set. A frame whose header is invalid or fails
its HCS sends only the trailer. o_rx_tuser is set on the last beat when
any flag of the trailer is set.

The trailer words are given in the following table.

=====  ========  =============================================
Word   Bits      Content
=====  ========  =============================================
0      31:0      RX timestamp bits 31:0
1      7:0       RX timestamp bits 39:32
1      15:8      configuration generation
1      18:16     rate code from the header
1      19        antenna port
2      15:0      flags
2      23:16     link quality, mean LLR magnitude
2      28:24     MAC header length from the header
3      13:0      payload length from the header
3      31:16     first-path offset ahead of the peak, 1/64 sample
=====  ========  =============================================

Unlisted bits are zero. The flags are given in the following table.

=====  ===================  ==================================================
Bit    Name                 Set when
=====  ===================  ==================================================
0      HCS_ERR              the header check sequence failed
1      CRC_ERR              the payload CRC-32 failed
2      HDR_INVALID          rate code 6 or 7, MAC header over 16 octets or
                            payload over 1,500 octets
3      CUT                  the payload was cut at the trailer reserve
4      ABORTED              an abort closed the packet
5      SHORT_EST            an early SFD shortened the channel estimate
6      TS_INVALID           the timestamp could not be formed
=====  ===================  ==================================================

5 Registers
===========

The register map is given in section 5 of this document as it is built.
