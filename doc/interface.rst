======================================
Mirabilite-UWB interface specification
======================================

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
o_ant_sel       out    1       antenna port, switched within an AoA frame
o_rf_tx_en      out    1       RF transmit enable
o_rf_rx_en      out    1       RF receive enable
==============  =====  ======  ================================================

o_gain sets the amplifier's gain in steps of 1 dB, 0 being the lowest.
The amplifier settles within 40 ns of a change. Converter samples are
6-bit two's complement. Lane k of a clock carries
sample 3 t + k of the stream, so lane 0 is the earliest. A DAC or ADC
sample on lane k in a clock whose device time is T has the time
T + 64 k at its port. The time of a DAC sample is the start of the sample
period for which the DAC holds it. An RX timestamp gives the arrival of
that instant of the first path's SFD reference sample, so the RX
timestamp of a frame less its TX time is the path delay.

2 Reset
=======

While i_rst_n is low, o_pready, o_tx_tready and o_rx_tvalid are low and
o_dac_valid is zero with zero samples. o_irq, o_rf_tx_en, o_rf_rx_en,
o_ant_sel and o_gain are registered, so they keep their values in the
first clock in which i_rst_n is low. From the clock after that first
clock, through the clock in which i_rst_n rises, o_irq, o_rf_tx_en,
o_rf_rx_en and o_ant_sel are low and o_gain is 0. Reset clears the device
time, all banks to their reset values, both FIFOs and every frame in
progress. The first clock after i_rst_n has been sampled high accepts an
APB access, a transmit beat and a receive handshake.

3 Transmit stream
=================

The MAC writes one packet per frame: the MAC header octets followed by
the payload octets, packed from octet 0 of the first beat. Every beat but
the last has all four i_tx_tkeep bits set. The last beat carries
i_tx_tlast and a contiguous i_tx_tkeep starting at bit 0. A frame is
started only when its whole packet is buffered. The buffer holds 512
words of four octets, and every packet starts on a new word. A packet of
no octets (no MAC header and an empty payload) is written as one beat
with i_tx_tlast high and i_tx_tkeep zero.

A packet of more than 1,516 octets is cut on write. The port keeps
o_tx_tready high and discards the rest of the packet through its last
beat, and the packet is marked for an error at its start. The lengths are
checked against the frame's MAC header length when the frame starts, so a
commit between writing a packet and starting it is safe. A packet whose
length is below the MAC header length or above it by more than 1,500
octets is dropped at its start with an error status.

An STS frame (5.11) takes no packet. Its start, a late start and an
abort of it never read, drop or free a buffered packet, so packets
written for later frames stay in order behind it.

4 Receive stream
================

Every frame that reaches SFD detection and reserves its trailer (below)
leaves as exactly one packet. The packet holds the MAC header octets and the payload octets, packed from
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
2      23:16     link quality, mean LLR magnitude (informative, scale in
                 the receiver description)
2      28:24     MAC header length from the header
3      13:0      payload length from the header
3      31:16     first-path offset ahead of the peak, 1/64 sample
=====  ========  =============================================

Unlisted bits are zero. The flags are given in the following table.

=====  ===================  ==================================================
Bit    Name                 Set when
=====  ===================  ==================================================
0      HCS_ERR              the HCS of a valid header failed
1      CRC_ERR              the payload CRC-32 failed
2      HDR_INVALID          rate code 6 or 7, MAC header over 16 octets or
                            payload over 1,500 octets
3      CUT                  the payload was cut at the trailer reserve
4      ABORTED              an abort closed the packet
5      SHORT_EST            an early SFD shortened the channel estimate
6      TS_INVALID           the timestamp could not be formed
7      STS_FAIL             the STS check of an STS frame failed (5.11)
8      AOA_INVALID          an AoA frame gave no valid angle of arrival
                            (5.12.2)
=====  ===================  ==================================================

A header found invalid is not checked against its HCS.

An STS frame has no header, so its packet holds only the four trailer
words. The rate code, MAC header length and payload length are zero, and
the STS and angle-of-arrival results take fields that such a frame does
not otherwise use, as given in the following table. The packet is written when both the
preamble timestamp and the STS result are known, or at once when an abort
closes the frame.

=====  ========  =============================================
Word   Bits      Content in an STS frame
=====  ========  =============================================
1      16        AOA_CLIP, the sine of the angle was limited
                 (5.12.2)
1      31:20     STS_DIFF, STS first path less the RX
                 timestamp, signed, 1/64 sample (5.11)
2      23:16     STS quality (5.11)
3      15:0      ANGLE, angle of arrival, signed, 2^-16 cycle
                 (5.12.2)
=====  ========  =============================================

The packets pass through a receive buffer of 512 words of 32 bits. A
frame reserves four trailer words at SFD detection. The reservation
succeeds when the free words, less the words already reserved by other
frames, are at least four and fewer than eight packets are queued or
reserved. A packet counts as queued from its reservation until the
output side takes it, which happens when the last beat of the packet
before it has been accepted, so while i_rx_tready stays low up to eight
packets wait behind the one being sent. A frame that cannot reserve is
dropped whole. It leaves no packet and is counted in RX_COUNTS (5.9). Octets are packed four to a
word, MAC header first, and a full word is written only while the free
words exceed the reserved words, this frame's own four included. The
first word that does not fit cuts the packet. No later data word of the
frame is written and the trailer carries CUT. A partial last word that
finds only the reserve free does not fit either, so the frame is then cut
after its full words. A partial last word and the
trailer are written when the frame ends. A packet is sent only when it is
whole, and the words of the packet being sent become free as they are
read into the two-word output stage, so up to two of its words are free
before any beat has been accepted. A maximal frame (16 + 1,500 octets) takes 383 words with its
trailer. CRC_ERR is judged on the whole decoded payload, so a cut frame
whose payload decoded correctly carries CUT alone.

5 Registers
===========

The host unit holds the register file, the three configuration banks, the
frame sequencer, the device time and the TX status FIFO. Software reaches
all of them through the APB4 port. In this section the access clock of a
write is the clock in which its access phase completes (PSEL, PENABLE and
PREADY high). A signal "in clock c" is its value between the rising edge
that starts clock c and the one that ends it, so a register written at the
end of clock c shows the new value in clock c + 1.

5.1 Register port
-----------------

Every access but a read of CIR_RE (5.10) completes with no wait state:
PREADY is high in the first clock of the access phase. PREADY is low while i_rst_n is low and in the
clock in which it rises, so an access phase in those clocks waits and
completes in the first clock after reset. PPROT is accepted and ignored.
PADDR bits 1:0 are ignored.

PSLVERR is set with PREADY in the following cases, and the access then
changes nothing:

* a read or write of an address that holds no register;
* a write to a read-only register;
* a read of CIR_RE while CIR_INFO.VALID is clear;
* a write to FRAME_CFG or RF_CFG that would leave a frame setting outside
  the range given for it in 5.2.

The range check is made on the register word as the write would leave it,
after the bytes whose strobes are low have been merged from the old value.
N_REP and N_CIR share FRAME_CFG, so the rule that N_REP is at least
N_CIR + 8 is checked on the merged word of one write. A change that moves
both fields (for example N_CIR from 8 to 20 with N_REP from 16 to 28) is
made in one write with both byte strobes set, or in an order in which every
intermediate word is in range. A refused write sets no ERROR or IRQ_STATUS
bit. Because the reset values are in range, the shadow, pending and active
banks never hold a setting outside these ranges.

Reads of the write-only registers (CMD, TXS_POP, STS_KEY0 to STS_KEY3)
return zero with no error. PSTRB selects the bytes that a write changes.
For a command, W1C or clearing register, a bit whose byte strobe is low is
written as zero. Read data is zero whenever PSLVERR is set or no read is
in progress.

5.2 Register map
----------------

The registers are listed in the following table. Access types are RW
(read and write), RO (read only), WO (write only, reads zero), W1C (write
one to clear) and WC (any write clears the fields whose byte strobes are
set).

=======  ====================  ======  ====================================
Offset   Name                  Access  Content
=======  ====================  ======  ====================================
0x000    ID                    RO      block identifier, 0x4D554201
0x004    CMD                   WO      commands (5.5)
0x008    STATUS                RO      sequencer and commit state
0x00C    IRQ_STATUS            W1C     interrupt events (5.8)
0x010    IRQ_ENABLE            RW      interrupt enables, same bits
0x014    ERROR                 W1C     sticky error flags (5.8)
0x018    TIME_LO               RO      device time bits 31:0
0x01C    TIME_HI               RO      device time bits 39:32 (5.3)
0x020    TIME_LOAD_LO          RW      time to load, bits 31:0
0x024    TIME_LOAD_HI          RW      time to load, bits 39:32 in 7:0
0x028    TX_TIME_LO            RW      delayed start time, bits 31:0
0x02C    TX_TIME_HI            RW      delayed start time, bits 39:32
0x030    COMMIT_TIME_LO        RW      timed commit time, bits 31:0
0x034    COMMIT_TIME_HI        RW      timed commit time, bits 39:32
0x038    RX_COUNTS             WC      receive counters (5.9)
0x03C    RX_TS_LO              RO      last RX timestamp, bits 31:0
0x040    RX_TS_HI              RO      last RX timestamp, upper fields
0x044    RX_STS                RO      result of the last STS packet (5.11)
0x048    RX_STS_CTR            RO      counter of the last STS packet
0x04C    RX_AOA                RO      PDoA and angle of the last STS packet (5.12)
0x050    TXS_INFO              RO      TX status record at the head (5.7)
0x054    TXS_TIME_LO           RO      DAC-port SFD time, bits 31:0
0x058    TXS_TIME_HI           RO      DAC-port SFD time, bits 39:32
0x05C    TXS_ANT_TIME_LO       RO      antenna SFD time, bits 31:0
0x060    TXS_ANT_TIME_HI       RO      antenna SFD time, bits 39:32
0x064    TXS_POP               WO      any write, whatever its strobes, removes the head record
0x068    RX_AOA_INFO           RO      path magnitudes of the last STS packet
0x080    FRAME_CFG             RW      shadow bank, frame format
0x084    RF_CFG                RW      shadow bank, radio and receive mode
0x088    ANT_DELAY             RW      shadow bank, antenna delays
0x08C    LISTEN_TIMEOUT        RW      shadow bank, listen time-out
0x090    TURNAROUND            RW      shadow bank, turnaround delay
0x0A0    ACT_FRAME_CFG         RO      active bank, layout of FRAME_CFG
0x0A4    ACT_RF_CFG            RO      active bank, layout of RF_CFG
0x0A8    ACT_ANT_DELAY         RO      active bank, layout of ANT_DELAY
0x0AC    ACT_LISTEN_TIMEOUT    RO      active bank, layout of LISTEN_TIMEOUT
0x0B0    ACT_TURNAROUND        RO      active bank, layout of TURNAROUND
0x0B4    ACT_STS_TX_CTR        RO      active bank, TX_V[31:0]
0x0B8    ACT_STS_RX_CTR        RO      active bank, RX_V[31:0]
0x0C0    DET_THRESHOLD         RW      live detection threshold
0x0C4    FP_CTRL               RW      live first-path settings
0x0C8    AGC_CTRL              RW      live AGC settings
0x0CC    STS_CTRL              RW      live STS check settings
0x0D0    CIR_CTRL              RW      channel estimate bin to read (5.10)
0x0D4    CIR_RE                RO      real part of the bin, captures CIR_IM
0x0D8    CIR_IM                RO      imaginary part, advances the bin
0x0DC    CIR_INFO              RO      estimate summary
0x0E0    AOA_CFG               RW      live antenna spacing (5.12)
0x0E4    AOA_CAL               RW      live phase calibration
0x0E8    AOA_CAL_CTRL          RW      calibration run control
0x0EC    AOA_CAL_RES           RO      calibration run result
0x100    STS_KEY0              WO      shadow bank, key K, word 0
0x104    STS_KEY1              WO      shadow bank, key K, word 1
0x108    STS_KEY2              WO      shadow bank, key K, word 2
0x10C    STS_KEY3              WO      shadow bank, key K, word 3
0x110    STS_TX_V0             RW      shadow bank, TX_V, word 0
0x114    STS_TX_V1             RW      shadow bank, TX_V, word 1
0x118    STS_TX_V2             RW      shadow bank, TX_V, word 2
0x11C    STS_TX_V3             RW      shadow bank, TX_V, word 3
0x120    STS_RX_V0             RW      shadow bank, RX_V, word 0
0x124    STS_RX_V1             RW      shadow bank, RX_V, word 1
0x128    STS_RX_V2             RW      shadow bank, RX_V, word 2
0x12C    STS_RX_V3             RW      shadow bank, RX_V, word 3
=======  ====================  ======  ====================================

The fields are given in the following table. Bits not listed read zero
and ignore writes. Reset values are hexadecimal unless marked otherwise.

====================  =======  ================  =========  ==========================================
Register              Bits     Field             Reset      Meaning
====================  =======  ================  =========  ==========================================
CMD                   0        TX_START          0          start a frame now (5.5)
CMD                   1        TX_START_AT       0          start a frame at TX_TIME (5.6)
CMD                   2        RX_START          0          start listening
CMD                   3        RX_STOP           0          stop listening
CMD                   4        ABORT             0          abort every activity
CMD                   8        COMMIT            0          commit the shadow bank at a frame boundary
CMD                   9        COMMIT_AT         0          commit the shadow bank at COMMIT_TIME
CMD                   16       TIME_LOAD         0          load the device time
STATUS                2:0      STATE             0          sequencer state (5.5)
STATUS                3        PKT_READY         0          the transmit path holds a whole packet
STATUS                4        PENDING           0          a commit is pending
STATUS                5        TIMED             0          the pending commit is timed
STATUS                15:8     GEN               0          generation of the active bank
STATUS                19:16    TXS_COUNT         0          records in the TX status FIFO
STATUS                20       RF_TX_EN          0          o_rf_tx_en
STATUS                21       RF_RX_EN          0          o_rf_rx_en
STATUS                22       STS_READY         0          key and both counter values loaded (5.11)
STATUS                23       AOA_CAL_BUSY      0          a calibration run is in progress (5.12.4)
TIME_LOAD_LO          31:0     TIME              0          time to load, bits 31:0
TIME_LOAD_HI          7:0      TIME_HI           0          time to load, bits 39:32
TX_TIME_LO            31:0     TIME              0          delayed start time, bits 31:0
TX_TIME_HI            7:0      TIME_HI           0          delayed start time, bits 39:32
COMMIT_TIME_LO        31:0     TIME              0          timed commit time, bits 31:0
COMMIT_TIME_HI        7:0      TIME_HI           0          timed commit time, bits 39:32
FRAME_CFG             2:0      RATE              3          rate code of transmitted frames, 0 to 5
FRAME_CFG             8:4      MHR_LEN           0          MAC header octets, 0 to 16
FRAME_CFG             12       STS_MODE          0          send and receive STS frames
FRAME_CFG             14:13    STS_SEG           0          STS segments, 0 to 2 for 1, 2 or 4
FRAME_CFG             15       AOA_MODE          0          receive STS frames as AoA frames (5.12)
FRAME_CFG             23:16    N_REP             10         preamble pairs N_rep, 16 to 128 (16)
FRAME_CFG             30:24    N_CIR             8          estimate pairs N_cir, even, 2 to 64
RF_CFG                0        ANT_SEL           0          antenna port
RF_CFG                12:8     CARRIER_RATIO2    0D         carrier ratio times 2, 6 to 16 (6.5)
RF_CFG                16       RX_CONTINUOUS     0          keep listening after a frame
RF_CFG                17       RX_REARM          0          listen again after an abort
RF_CFG                18       TURNAROUND_EN     0          listen after every sent frame
ANT_DELAY             15:0     ANT_DELAY0        0          antenna delay of port 0, time units
ANT_DELAY             31:16    ANT_DELAY1        0          antenna delay of port 1, time units
LISTEN_TIMEOUT        31:0     LISTEN_TIMEOUT    0          listen limit in clocks, 0 for none
TURNAROUND            23:0     TURNAROUND_DELAY  0          clocks from TX done to listening
DET_THRESHOLD         15:0     DET_THRESHOLD     0800       detection threshold, unsigned 8.8 (8.0)
FP_CTRL               7:0      FP_FACTOR         40         first-path threshold over the noise floor, unsigned 4.4 (4.0)
FP_CTRL               14:8     FP_WINDOW         40         first-path search window in bins (64)
AGC_CTRL              0        AGC_ENABLE        1          AGC loop on, else GAIN_MANUAL drives o_gain
AGC_CTRL              15:8     AGC_TARGET        80         target mean power per complex sample, LSB squared (128)
AGC_CTRL              21:16    AGC_BLANK         20         clocks of settling after a gain step (32)
AGC_CTRL              29:24    GAIN_MANUAL       20         gain word when the AGC is off (32)
STS_CTRL              7:0      STS_THRESH        80         first-path threshold over E, unsigned 5.3 (16.0)
STS_CTRL              15:8     STS_MIN_QUAL      20         smallest quality that passes (32)
STS_CTRL              26:16    STS_TOL           020        largest absolute STS_DIFF that passes, 1/64 sample (32)
STS_CTRL              30:28    STS_FLOOR         4          first-path floor, right shift of the largest power
RX_TS_HI              7:0      TS_HI             0          timestamp bits 39:32
RX_TS_HI              8        TS_INVALID        0          the timestamp could not be formed
RX_TS_HI              31:16    FP_OFFSET         0          first-path offset ahead of the peak, 1/64 sample
RX_STS                11:0     DIFF              0          STS_DIFF of the last STS packet, signed
RX_STS                23:16    QUALITY           0          STS quality of the last STS packet
RX_STS                24       FAIL              0          STS_FAIL of the last STS packet
RX_STS                25       AOA_INVALID       0          AOA_INVALID of the last STS packet
RX_STS                26       AOA_CLIP          0          AOA_CLIP of the last STS packet
RX_AOA                15:0     PDOA              0          PDoA of the last STS packet, signed, 2^-16 cycle
RX_AOA                31:16    ANGLE             0          angle of arrival of the last STS packet, signed, 2^-16 cycle
RX_AOA_INFO           15:0     MAG0              0          first-path magnitude on port 0, lag units / 64
RX_AOA_INFO           31:16    MAG1              0          first-path magnitude on port 1, lag units / 64
RX_STS_CTR            31:0     CTR               0          RX_V[31:0] used by the last STS packet
ACT_STS_TX_CTR        31:0     CTR               0          active TX_V[31:0], advanced at each STS start
ACT_STS_RX_CTR        31:0     CTR               0          active RX_V[31:0], advanced by each passed frame
CIR_CTRL              9:0      BIN               0          next bin to read, 0 to 1,023
CIR_RE                31:0     RE                0          real part of bin BIN, sign-extended from 24 bits
CIR_IM                31:0     IM                0          imaginary part captured by the last CIR_RE read
CIR_INFO              9:0      PEAK_BIN          0          bin of the largest magnitude
CIR_INFO              22:16    PAIRS             0          pairs accumulated, est.pairs
CIR_INFO              24       VALID             0          the estimate can be read
CIR_INFO              25       reserved          0          reads zero
AOA_CFG               15:0     SPACING           8000       wavelength over antenna spacing, unsigned 2.14 (2.0)
AOA_CAL               15:0     PHASE             0          phase subtracted from every PDoA, signed, 2^-16 cycle
AOA_CAL_CTRL          0        START             0          start a calibration run, reads zero
AOA_CAL_CTRL          1        LOAD              0          copy the run's MEAN into AOA_CAL when it completes
AOA_CAL_CTRL          7:4      LOG2N             0          the run takes 2^LOG2N frames, 9 to 15 act as 8
AOA_CAL_RES           15:0     MEAN              0          mean raw PDoA of the last run, signed, 2^-16 cycle
AOA_CAL_RES           23:16    COHERENCE         0          length of the mean phasor of the last run, 1/256
AOA_CAL_RES           31       DONE              0          a run has completed since the last START
STS_KEYi              31:0     KEY               0          key bytes 4i to 4i + 3, byte 4i in bits 31:24
STS_TX_Vi             31:0     TX_V              0          TX_V bytes 4i to 4i + 3, byte 4i in bits 31:24
STS_RX_Vi             31:0     RX_V              0          RX_V bytes 4i to 4i + 3, byte 4i in bits 31:24
====================  =======  ================  =========  ==========================================

Every bit of TIME_LOAD_LO, TX_TIME_LO and COMMIT_TIME_LO reads back as
written, bits 5:0 included, although the times they set ignore those bits.
DET_THRESHOLD is the detection threshold relative to the mean detection
metric of noise alone, FP_FACTOR the first-path threshold relative to the
noise floor of the channel estimate, and AGC_TARGET the mean of
re^2 + im^2 per ADC sample that the AGC aims at. The first-path threshold
is held at a floor while the estimate shows too little noise at the ADC to
break up the rounding of a path, which keeps the rounding sidelobes of a
noise-free path from being taken for its first path. The floor follows the
spread of the estimate, the mean difference between the magnitudes of
adjacent bins among its first 128 (both in the magnitude units of the
channel-estimate unit description, section 4): 1,152 per estimate pair
while the square of the spread is at most 256 times the pairs, 512 per
estimate pair while it is at most 3,584 times the pairs, and none above,
where the threshold is FP_FACTOR times the noise floor alone (the
first-path unit description, section 2.1). The live registers reach o_live
in the clock after the write and may be written at any time. AOA_CFG and
AOA_CAL reach the AoA unit in the same way. With AGC_ENABLE clear, o_gain
takes GAIN_MANUAL two clocks after the access clock of the write.

5.3 Device time
---------------

The device time advances by 192 every clock, and bits 5:0 are always
zero. It is zero in the clock in which i_rst_n rises, so a read in the
first clock after reset returns 192. A read of TIME_LO returns the time of
its access clock and copies bits 39:32 of that time into TIME_HI, so a
read of TIME_LO then TIME_HI gives one consistent 40-bit value.

A write of CMD.TIME_LOAD in access clock a makes the time of clock a + 1
equal to TIME_LOAD_HI:TIME_LOAD_LO with bits 5:0 cleared. A delayed start
or timed commit that is waiting follows the loaded time (5.4, 5.6).

Times are compared modulo 2^40. A time t is at or past a time T when
(t - T) mod 2^40 is below 2^39.

5.4 Configuration banks and commit
----------------------------------

Every frame setting (FRAME_CFG, RF_CFG, ANT_DELAY, LISTEN_TIMEOUT,
TURNAROUND, and the STS key and counter values of 5.11) has a shadow, a
pending and an active copy. Software writes
the shadow bank. The active bank drives o_cfg, together with the 8-bit
generation, and can be read back at the ACT registers. Its reset value is
the reset value of the shadow bank, with generation zero.

A write of CMD.COMMIT or CMD.COMMIT_AT in access clock a copies the shadow
bank into the pending bank at once, with the mode (boundary or timed) and,
for COMMIT_AT, the value of COMMIT_TIME. A request made while another is
pending replaces its contents, mode and time. If both bits are written
together the request is timed. A request whose access clock is the clock
in which the pending commit is applied replaces nothing. The earlier
request's bank is applied in that clock, and the new request becomes the
pending commit, applied later by the rules below.

A pending commit is applied in clock c when every one of these holds:

* it was requested before clock c;
* it is in boundary mode, or it is timed and due in clock c;
* no frame is in progress in clock c;
* no acquisition counts in clock c (5.5);
* no TX command is accepted in clock c.

Applying copies the pending bank to the active bank and increments the
generation (modulo 256), so o_cfg shows the new bank from clock c + 1.
o_cfg changes in no other clock. A boundary commit requested while idle in
access clock a is therefore seen on o_cfg from clock a + 2. A timed commit
is due from the clock after the first clock c > a whose device time is at
or past COMMIT_TIME (bits 5:0 ignored), and stays due once it is due, also
across a load of the device time. The STS key and counter values are
copied only when they were written (5.11).

A transmit frame is in progress from the clock after its TX command is
accepted until the clock of tx_stat.done. It ends earlier in the clock of
a refusal by the transmit path (tx_stat.result_valid with a result other
than TXR_OK), in the clock before tx_cmd.drop for a late start, and in the
access clock of an abort. A receive frame is in progress from the clock
after an acquisition that counts (5.5) until the clock of acq_evt.released,
acq_evt.sfd_timeout or rx_evt.hdr_err, or the access clock of an abort or
of an accepted TX command. A commit that waits for a frame is therefore
applied in the clock after the event that ends the frame. An acquisition
in the clock in which a commit would be applied wins, and the commit waits
for the end of the new frame.

If the receiver is listening in the clock of an application and keeps
listening, rx_cmd.restart pulses in the next clock, so the search restarts
under the new bank. If acq_evt.acquired is high in that same next clock,
the acquisition wins. The receive frame starts with the new bank and its
generation, and the restart has no effect because the receiver is no
longer searching.

An abort ends the frame in progress, so a boundary commit is applied in the
clock after the abort's access clock. A timed commit that is not yet due
stays pending and is applied when due. When the abort and the commit time
fall in the same clock, the commit is due while the frame is still in
progress, so it is applied with the abort in the clock after the abort's
access clock, exactly like a boundary commit.

The ranges of the frame settings (5.1, 5.2) are the receiver limits of the
air interface specification, section 10, with rate codes 0 to 5, MAC
headers of 0 to 16 octets and STS_SEG codes 0 to 2. Settings inside them can always be committed.

5.5 Sequencer
-------------

The sequencer runs the transmit path or the receive path, never both. Its
states, shown in STATUS.STATE, are given in the following table.

=====  ==========  ==================================================
Value  State       Meaning
=====  ==========  ==================================================
0      IDLE        no activity
1      TX_WAIT     a delayed start waits for its start clock
2      TX_SEND     a frame has been started and is being sent
3      TURNAROUND  a sent frame waits TURNAROUND_DELAY before listening
4      LISTEN      the receiver is armed and searching
5      RX_FRAME    a receive frame is in progress
6      REARM       one clock between an abort and listening again
=====  ==========  ==================================================

A write of CMD carries at most one sequencer command. When several of its
bits 4:0 are set, only the first of ABORT, TX_START_AT, TX_START, RX_START
and RX_STOP is taken, and the others are dropped without setting
ERROR.CMD_IGNORED. COMMIT, COMMIT_AT and TIME_LOAD act independently of
the sequencer bits. The effect of each command in each state is given in
the following table. "Ignored" sets ERROR.CMD_IGNORED and changes
nothing.

=============  ==================  ===============  ==============  ============================
Command        IDLE                TX_WAIT,         TURNAROUND      LISTEN, RX_FRAME
                                   TX_SEND
=============  ==================  ===============  ==============  ============================
TX_START(_AT)  accepted            ignored          accepted        accepted, receiver aborted
RX_START       accepted            ignored          accepted        ignored
RX_STOP        goes to IDLE        ignored          goes to IDLE    LISTEN goes to IDLE,
                                                                    RX_FRAME finishes the frame
ABORT          accepted            accepted         accepted        accepted
=============  ==================  ===============  ==============  ============================

A TX_START accepted in access clock a gives tx_cmd.start in clock a + 1
with tx_cmd.lane zero. If the receiver was listening or receiving (LISTEN,
RX_FRAME or REARM), rx_cmd.abort pulses in clock a + 1 and rx_cmd.arm is
low from clock a + 1, so an open receive frame is closed with its abort
flag. The start keeps its programmed time. This also holds when
acq_evt.acquired is high in clock a: the TX command wins and the new
receive frame is aborted.

tx_stat.result_valid must follow every tx_cmd.start and tx_cmd.drop in the
next clock. A refused start ends the frame with a status record. A started
frame ends at tx_stat.done. With TURNAROUND_EN set in the active bank, the
receiver is then armed after TURNAROUND_DELAY clocks: rx_cmd.arm rises in
clock d + TURNAROUND_DELAY + 1, where d is the clock of tx_stat.done.

RX_START accepted in access clock a raises rx_cmd.arm in clock a + 1. The
receive mode (RX_CONTINUOUS) is taken from the active bank when RX_START is
accepted and when listening begins after a turnaround or a re-arm.
LISTEN_TIMEOUT is taken from the active bank whenever listening begins,
also after a frame or a false alarm. With a non-zero LISTEN_TIMEOUT of N
clocks,
rx_cmd.arm stays high for exactly N clocks if nothing is acquired, then
the sequencer returns to IDLE and sets IRQ_STATUS.RX_TIMEOUT. An
acquisition in the last clock wins.

acq_evt.acquired counts only in a clock in which rx_cmd.arm is high. In
LISTEN it starts a receive frame. In single mode (RX_CONTINUOUS clear)
rx_cmd.arm falls in the next clock. In continuous mode it stays high. The
frame ends at acq_evt.released or rx_evt.hdr_err, after which the
sequencer listens again in continuous mode and returns to IDLE in single
mode. At acq_evt.sfd_timeout (a false alarm) it listens again in both
modes, unless RX_STOP was given during the frame. In continuous mode,
acq_evt.acquired in the clock of the event that ends a frame starts the
next receive frame at once. RX_STOP during a receive frame clears the
continuous mode, so the sequencer returns to IDLE when the frame ends,
whatever ends it. After acq_evt.sfd_timeout it is then in IDLE in the next
clock. RX_STOP in the clock of an acquisition lets that frame run, as in
RX_FRAME.

An acquisition whose acq_evt.acquired comes in a clock in which
rx_cmd.arm is low (the clock after LISTEN ended by its time-out or by
RX_STOP, or after a TX start) starts no frame. rx_cmd.abort pulses in the
next clock, and no RX_ACQ, RX_SFD, RX_DONE, counter change or packet
follows. The event changes no sequencer state and holds no commit, also
when RX_START, TX_START, ABORT or the application of a commit falls in its
clock. After RX_START in that clock, rx_cmd.arm and rx_cmd.abort are both
high in the next clock, and the search restarts.

A preamble is confirmed on the pair after the one on which it is detected,
and the channel estimate (5.10) starts four pairs after the confirming
pair. A preamble whose first sample reaches the ADC port while the
receiver listens, at least 720 clocks after the clock in which i_rst_n
rises and at least 699 clocks after the last restart of the search, is
detected on its pair 0 and confirmed on pair 1 (air interface
specification, section 2.2). The search restarts in the clock of
rx_cmd.abort or rx_cmd.restart and in the clock before acq_evt.released
or acq_evt.sfd_timeout. The confirmation comes later when listening
begins or the search restarts later, when a peak of a pair stays under
the detection threshold, when the pair 0 a peak comes while the
confirmation of an earlier noise crossing is pending and is not over four
times that crossing's metric, and when the next pair misses the
confirmation, which moves it two pairs later. The last three are to be
expected near -15 dB per sample. A frame confirmed on pair
N_rep - N_cir - 4 to N_rep - 5 has its estimate stopped by the first SFD
pair and carries SHORT_EST. With the smallest N_rep allowed, N_cir + 8,
that range starts at pair 4. A receive frame whose SFD has not completed within
N_rep + 8 pairs of its acquisition ends in an SFD time-out, so the
receiver's N_REP must be at least the sender's.

REARM lasts only the clock after the access clock of an ABORT. The next
register access completes two clocks after that access at the earliest,
so no command is ever seen in REARM, and the table has no column for it.

ABORT in access clock a pulses rx_cmd.abort in clock a + 1. It also pulses
tx_cmd.abort in clock a + 1 if a started frame has neither reached
tx_stat.done nor been refused, or tx_cmd.drop if a delayed start of a data
frame is waiting, so the waiting frame's packet is discarded. No
tx_cmd.drop is given for an STS frame. IRQ_STATUS.ABORT is set. The
sequencer goes to IDLE, or with RX_REARM set in the active bank to REARM
in clock a + 1 and LISTEN from clock a + 2, when rx_cmd.arm rises again.
The DAC gives no sample after clock a + 1.

o_rf_tx_en is high in TX_SEND, which lasts from the clock of tx_cmd.start
through the clock of tx_stat.done (or of the refusal or the abort).
o_rf_rx_en is high in LISTEN, RX_FRAME and REARM. o_ant_sel is the
antenna port of the active bank, which cannot change during a frame. An
AoA frame takes some of its segments on the other port (5.12.1). Each of
o_rf_tx_en, o_rf_rx_en and o_ant_sel is driven straight from a register.

5.6 Delayed transmit
--------------------

TX_START_AT sends the frame so that its SFD reference leaves the DAC port
at TX_TIME with bits 5:0 cleared. N_rep is taken from the active bank in
the access clock a. For every clock c from a + 1 on, the sequencer
computes

.. code-block:: text

   D(c) = (TX_TIME[39:6] - 2048 (N_rep + 8) - 3 TX_LATENCY - 3
           - t(c)[39:6]) mod 2^34

where t(c) is the device time of clock c and TX_LATENCY is the transmit
path's latency of 12 clocks from tx_cmd.start to the first sample at the
DAC port (mub_pkg). If D(c) is below 3, tx_cmd.start is given in clock
c + 1 with tx_cmd.lane equal to D(c). The first sample then leaves in clock c + 1 + TX_LATENCY on that lane, which
puts the SFD reference exactly at TX_TIME. If D(c) is 2^33 or more, the
time is already past or inside the pipeline lead: tx_cmd.drop is given in
clock c + 1 instead, the packet is discarded and a LATE record is
written. For an STS frame no tx_cmd.drop is given, and the LATE record is
written in the same clock as for a data frame.
In the access clock of a TIME_LOAD the sequencer does neither and
evaluates D again in the next clock. With no load, a start whose clock
c + 1 would be a + 1 or earlier is late, and the earliest start that is
sent is in clock a + 2.

5.7 TX status FIFO
------------------

Every TX command that was accepted writes one record into an 8-record
FIFO when its frame ends: at tx_stat.done, at a refusal, at the drop of a
late start (one clock after tx_cmd.drop) and at an abort. A record written
while the FIFO is full is lost and sets ERROR.TXS_OVERFLOW, unless a pop
is made in the same clock. TXS_INFO and the time registers show the
oldest record, and any write to TXS_POP, whatever its strobes, removes
it. A pop of an empty FIFO does nothing. The record fields are given in
the following table.

==================  =======  ==========  ==========================================
Register            Bits     Field       Meaning
==================  =======  ==========  ==========================================
TXS_INFO            0        VALID       the FIFO holds a record
TXS_INFO            3:1      RESULT      outcome, see below
TXS_INFO            4        ANT         antenna port of the frame
TXS_INFO            15:8     GEN         generation of the frame's bank
TXS_INFO            26:16    OCTETS      packet octets from tx_stat
TXS_INFO            31:28    COUNT       records in the FIFO
TXS_TIME_LO/HI      39:0     DAC time    SFD reference at the DAC port
TXS_ANT_TIME_LO/HI  39:0     ANT time    DAC time plus the port's antenna delay
==================  =======  ==========  ==========================================

The results are 0 SENT, 1 LATE, 2 NO_PACKET, 3 BAD_LEN and 4 ABORTED. For
a delayed frame the DAC time equals TX_TIME with bits 5:0 cleared, also
when the frame is late or aborted. For an immediate frame started in clock
s it is 64 (t(s)[39:6] + 3 TX_LATENCY + 2048 (N_rep + 8)) mod 2^40, and a
frame refused by the transmit path reports that value too. The antenna
time adds ANT_DELAY0 or ANT_DELAY1 of the frame's port modulo 2^40. The
generation, port and delay are those of the active bank when the command
was accepted. OCTETS is the octet count that tx_stat gives with the
result of the start or drop. It is zero for NO_PACKET and 1,516 for a
packet that was cut on write (BAD_LEN). An ABORTED record carries the
count of the start's result when the abort came after that result or in
its clock, the count of the drop's result when a waiting delayed start
was aborted, and zero when the abort came in the clock of tx_cmd.start.
An abort in the clock of tx_stat.done leaves a SENT record.
Every record of an STS frame carries zero OCTETS.

5.8 Interrupts and errors
-------------------------

o_irq is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE, so
it rises in the clock after the event or after the enabling write. A
status bit is set by its event and cleared by writing one to it. An event
in the clock of the clearing write keeps its bit set. The bits of
IRQ_STATUS and ERROR are given in the following table.

==========  ===  ==============  =========================================
Register    Bit  Name            Set when
==========  ===  ==============  =========================================
IRQ_STATUS  0    TX_DONE         a SENT record is written
IRQ_STATUS  1    TX_FAIL         any other record is written
IRQ_STATUS  2    RX_ACQ          acq_evt.acquired with rx_cmd.arm high
IRQ_STATUS  3    RX_SFD          acq_evt.sfd_found
IRQ_STATUS  4    RX_DONE         rx_evt.frame_done
IRQ_STATUS  5    RX_HDR_ERR      rx_evt.hdr_err
IRQ_STATUS  6    RX_TIMEOUT      the listen time-out ended listening
IRQ_STATUS  7    COMMIT          a commit is applied
IRQ_STATUS  8    ABORT           an ABORT command is accepted
IRQ_STATUS  9    ERROR           any ERROR bit is set by its event
IRQ_STATUS  10   AOA_CAL_DONE    a calibration run completes (5.12.4)
ERROR       0    TXS_OVERFLOW    a TX status record was lost
ERROR       1    CMD_IGNORED     a sequencer command was ignored
ERROR       2    RX_DROPPED      rx_evt.dropped
ERROR       3    RX_CUT          rx_evt.cut
ERROR       4    STS_KEY         an STS frame met STS_READY clear (5.11)
ERROR       5    STS_LIMIT       an STS frame met a full counter (5.11)
==========  ===  ==============  =========================================

5.9 Receive status
------------------

RX_COUNTS holds four saturating 8-bit counters: frames delivered
(rx_evt.frame_done, one for every packet written, header errors
included) in bits 7:0, header errors (rx_evt.hdr_err) in 15:8,
false alarms (acq_evt.sfd_timeout) in 23:16 and dropped frames
(rx_evt.dropped) in 31:24. A write clears the counters whose byte strobes
are set. An event in the clock of the clearing write leaves that counter
at one. A frame that is dropped for want of buffer space is still decoded,
so if its header then fails it also counts as a header error (and sets
IRQ_STATUS and ERROR as a header error does), although it leaves no
packet. RX_TS_LO and RX_TS_HI hold the last ts of the first-path unit.

5.10 Channel estimate readout
-----------------------------

The channel estimate of the last received frame can be read bin by bin.
Bin b holds the exact integer sum over the accumulated pairs n of

.. code-block:: text

   C_a[P_n - 256 + b] + q_n C_b[P_n + 768 + b]

with C_a, C_b, P_n and q_n as the design description defines them for the
estimate (section 3.5 there). The rails are 24-bit two's complement. For a
single path with no noise every bin but the two plateau bins of the path
is zero, apart from the correlation of the sample quantization and the
residue of the DC removal, which takes in the preamble's own mean. That
residue is -32 times the held DC estimate of each rail in every bin for
each accumulated pair, plus the partial code sums of the DC estimate's
steps within the first estimate pair, whose samples pass the DC removal
before the hold rises. For a path whose chips reach the ADC at +-10
steps, the level at which the transmitter sends the preamble, a
calculation of the front end's DC loop with the hold at every point of
that pair bounds the residue at 1/400 of the plateau at every N_cir.

CIR_INFO.VALID is set when the estimate of a frame with at least one
folded two-pair group has been read out to the first-path unit and the rake,
which is before the frame's timestamp is reported. It is cleared by reset
and in the clock after every acq_evt.acquired, which is the first clock
of the next receive frame (STATUS.STATE shows RX_FRAME) unless the
acquisition does not count (5.5). PEAK_BIN and PAIRS describe the same estimate and change only
when VALID is set. PAIRS counts the pairs of the folded groups, an even
number from 2 to N_cir. An estimate stopped by the SFD before its first
group was folded is empty and leaves VALID clear, because a group is
complete only when the pair after it is positive.

A read of CIR_RE while VALID is set is extended by wait states (PREADY
low) until the bin arrives, at most 8 clocks after its access phase
starts. It returns the real part of bin CIR_CTRL.BIN and captures the
imaginary part of the same bin into CIR_IM. A read of CIR_IM returns that
capture and advances BIN by one, modulo 1,024, so a loop of CIR_RE and
CIR_IM reads walks the estimate from any start bin. A read of CIR_RE while
VALID is clear completes without wait states, with PSLVERR and zero data,
and captures nothing. A receive frame that starts during the wait states
of a CIR_RE read does not change the bin that the read returns.

5.11 STS frames
---------------

With FRAME_CFG.STS_MODE set in the active bank, every frame that is
started is sent as an STS frame of N_seg segments (air interface
specification, section 12), and every frame that is acquired is received
as one. The chips come from the session key K and a 128-bit counter
value, TX_V for the frames that the block sends and RX_V for the frames
that it receives. Software places an identifier of the sender in
V[127:32], so that every sender has its own counter space, and V[31:0]
counts AES blocks. K, TX_V and RX_V are each written as four words. Word i
holds bytes 4i to 4i + 3 with byte 4i in bits 31:24, so word 3 of a
counter value holds V[31:0].

5.11.1 Loading
~~~~~~~~~~~~~~

K, TX_V and RX_V each have a written flag in the shadow bank. A write to
any of the four words of a value sets its flag, whatever its strobes. A
commit request (5.4) ORs the three flags into the pending bank, so that a
request that replaces a pending one keeps the flags of the earlier
request, and clears them in the shadow bank. A request in the clock of an
application carries only the shadow flags, because the applied request has
used its own. Applying the commit copies every flagged value to the active
bank and clears the pending flags. A value whose flag is clear keeps its
active value, with every advance it has made. The active key cannot be
read.

STATUS.STS_READY is set when the active key was loaded by a commit and
both TX_V and RX_V were loaded by that commit or a later one. Reset
clears it. A commit that loads the key but not TX_V, RX_V or both clears
it until the missing values have been loaded by a later commit.

A frame may use its counter value V when STS_READY is set and
V[31:0] + 16 N_seg, computed without wrapping, is at most FFFFFFFF. The
advanced value therefore always fits, and V[31:0] never wraps. Software
must load a new key or a new V[127:32] before the counter runs out.

5.11.2 Transmit
~~~~~~~~~~~~~~~

The transmit path latches K, the active TX_V and N_seg in the clock of
tx_cmd.start. An STS start that may use its counter gives TXR_OK with 0
octets, also when no packet is buffered, and the active TX_V[31:0]
advances by 16 N_seg in the clock of that tx_stat.result_valid. A frame
that is later aborted has therefore used its blocks, and no block is sent
twice. An STS start that may not use its counter gives TXR_BAD_LEN with 0
octets, sends nothing and leaves TX_V unchanged. It sets ERROR.STS_KEY
when STS_READY was clear and ERROR.STS_LIMIT otherwise, in the clock of
that tx_stat.result_valid.

The TX status records of STS frames follow 5.7, and a buffered packet is
never touched (section 3).

5.11.3 Receive check
~~~~~~~~~~~~~~~~~~~~

The receive path latches K, the active RX_V and N_seg at acq_evt.acquired
and runs acquisition, the channel estimate and the first-path unit on the
preamble as for any frame, which gives the RX timestamp ts. It then
correlates the STS at 64 lags around the SFD reference of the tracked path
(STS unit description, section 4), finds the STS first path and expresses
it as a time ts_sts in the units of ts, with the antenna delay removed as
in ts. The STS unit description (section 5) gives the search, the fit, the
drift correction and the quality in full. The result is

.. code-block:: text

   STS_DIFF = ts_sts - ts, taken modulo 2^40 as a signed value,
              saturated to -2,047 .. +2,047 (1/64 sample)

so a positive STS_DIFF puts the STS path later than the preamble's first
path. The quality is 8 log2 of the STS path's power over an energy
reference that bounds the mean power of a lag that holds no path, in a
piecewise-linear form, from 0 to 255.

The frame passes when every one of these holds:

* it may use its counter value (5.11.1);
* TS_INVALID is clear;
* FP_OFFSET is at most 3,584 (56 samples), because the STS lags reach no
  further ahead of the tracked path;
* a lag crosses the STS threshold;
* the absolute value of STS_DIFF is at most STS_TOL;
* the quality is at least STS_MIN_QUAL.

Otherwise STS_FAIL is set. STS_DIFF and the quality are zero when the
frame may not use its counter value, when no lag crosses the threshold and
when an abort closes the packet before the result. Because of the third
rule, FP_WINDOW should be at most 56 bins for STS frames, so that the
preamble search never reports a first path that the STS check cannot see. A frame that may
not use its counter value sets ERROR.STS_KEY or ERROR.STS_LIMIT as on
transmit, in the clock of its result.

The active RX_V[31:0] advances by 16 N_seg in the clock of the result of
a frame that passes. A frame that fails, or ends before its result, leaves
RX_V unchanged. A frame that cannot reserve its trailer (section 4) is
still checked and advances RX_V when it passes.

In an AoA frame the check uses only the segments received on the frame's
own port, and the result is given with the AoA result, a fixed number of
clocks later (5.12.2). The clock of the result in this section is then
the clock of that later result.

STS_CTRL is read once per frame, when the search starts (STS unit
description, section 6). A write applies to every frame whose search
starts in a later clock. STS_THRESH and STS_FLOOR set the threshold,
STS_TOL and STS_MIN_QUAL the pass rule.

5.11.4 Packet and RX_STS
~~~~~~~~~~~~~~~~~~~~~~~~

The packet of an STS frame is the trailer of section 4 with the STS
fields. RX_STS and RX_STS_CTR show the fields of every STS packet, also of
one closed by an abort, from the clock after its rx_evt.frame_done, and
hold them until the next STS packet. RX_STS_CTR is the RX_V[31:0] that the
frame latched, so software can find the peer's counter after a loss. A
frame that leaves no packet leaves both registers unchanged.

5.11.5 Requests that meet
~~~~~~~~~~~~~~~~~~~~~~~~~

The outcomes of requests that meet on the STS state are given in the
following table.

==========================================  ===================================================
Case                                        Outcome
==========================================  ===================================================
an advance in the clock in which a commit   the advance acts on the old value. A commit that
is applied                                  loads that value overwrites it, any other keeps the
                                            advanced value
a write of a key or counter word, or a      both take effect, because the write and the request
commit request, in the clock of an advance  change the shadow and pending banks and the advance
                                            the active bank
a commit requested during an STS frame      it waits for the end of the frame (5.4). A receive
                                            frame ends at acq_evt.released, 1,024 samples after
                                            its last sample
ABORT during an STS transmit frame          the frame stops (5.5). TX_V keeps its advance, the
                                            record is ABORTED with zero OCTETS and no packet is
                                            touched
ABORT during an STS receive frame after     the packet is closed at once with ABORTED and
its SFD and before its result               STS_FAIL, zero STS_DIFF and quality. RX_V does not
                                            advance, and RX_STS is loaded from the packet
a result in the clock of rx_cmd.abort       the result is discarded, with the outcome of the
                                            row above
a TX start accepted during an STS receive   the receive frame is aborted as in the row above
frame, also in the clock of its SFD         (5.5). The transmit frame uses TX_V, so it takes no
                                            block of the frame being received
ABORT during an STS receive frame after     the packet is closed with ABORTED and keeps the
its result and before its packet is         result, so RX_V keeps the advance of a frame that
written                                     passed
a read of ACT_STS_TX_CTR or ACT_STS_RX_CTR  the value before the advance
in the clock of an advance
reset                                       K, TX_V, RX_V, their flags, STS_READY, RX_STS,
                                            RX_STS_CTR and STS_CTRL return to their reset
                                            values, and a frame in progress ends as in
                                            section 2
==========================================  ===================================================

5.12 Angle of arrival
---------------------

With FRAME_CFG.STS_MODE and FRAME_CFG.AOA_MODE both set in the active bank,
every frame that is received is an AoA frame. The receiver takes some
segments of the STS on the other antenna port, measures the phase
difference of arrival (PDoA) of the STS first path between the two ports
and converts it to an angle of arrival. The sender sends an ordinary STS
frame (air interface specification, section 12.4), so AOA_MODE has no
effect on transmit, and it has no effect without STS_MODE. A frame uses the
bank latched at its start. The AoA unit description gives the arithmetic
in full.

5.12.1 Antenna pattern
~~~~~~~~~~~~~~~~~~~~~~

Let R be the frame's port (RF_CFG.ANT_SEL) and O the other port. The
segments received on O are given in the following table. Every other
segment is received on R.

=====  ==================
N_seg  Segments on port O
=====  ==================
1      none
2      0
4      1 and 2
=====  ==================

The last segment is therefore always received on R. A frame of one
segment gives no angle. With four segments the O segments have the same
mean time as the R segments, which cancels a phase that grows linearly
over the frame, such as that of a residual carrier offset. With two
segments it does not cancel. A residual offset of 1.8 kHz, the largest
seen at -15 dB per sample in the acquisition tests (acquisition unit
description, section 9), turns the 5,120 samples between the two
segments into 3.3 degrees of PDoA, with a sign that depends on the
frame's port. Four segments are therefore recommended for AoA frames.

The chips of segment s start at sample x_s = sfd_idx + 1024 + 5120 s,
where sfd_idx is the SFD reference sample of the tracked path (STS unit
description, section 4.1). When segment s is received on another port
than segment s - 1 (R before segment 0), o_ant_sel changes in the clock
after the clock in which the front end's output carries sample x_s - 512
on any lane. With the front-end latency of 7 clocks, the first ADC sample
taken on the new port is x_s - 490, x_s - 489 or x_s - 488, depending on
the lane. The correlator reads segment s from sample x_s - 56, so the
antenna switch, the radio and the converter have 432 samples (432.7 ns)
to settle. The change falls in the silent gap of the segment. A frame
that returns to R does so in the same way at the start of its next R
segment (x_1 - 512 for two segments, x_3 - 512 for four).

In clock c, o_ant_sel is ANT_SEL of the active bank, inverted when the
AoA unit holds port O in clock c and STATUS.STATE is RX_FRAME in clock c.
A frame that ends early (an abort, a TX start that aborts the receiver,
or the SFD of a next frame) therefore leaves o_ant_sel on R from the
first clock outside RX_FRAME.

The RX timestamp, the antenna delay of the frame and the trailer's
antenna port are those of R, on which the preamble is received. Both
ports are read at the lag of the STS path's peak on R, so the signal
paths of the two ports (antenna, cable and switch) must have delays
within a quarter sample (250 ps) of each other. ANT_DELAY0 and
ANT_DELAY1 do not correct the phase.

5.12.2 Result
~~~~~~~~~~~~~

The AoA unit receives the STS result of every STS frame (5.11.3) with
the correlation values of both ports at the STS path's peak. In a frame
that is not an AoA frame it passes the STS result on unchanged in the
same clock. In an AoA frame it holds the STS result and passes it on
with the AoA result a fixed number of clocks later, below 100 (AoA unit
description, section 6). Every consequence of the STS result follows the
clock of the result passed on. This holds for the RX_V advance,
ERROR.STS_KEY and ERROR.STS_LIMIT, the packet and RX_STS. The result is
never passed on in the clock of rx_cmd.abort, tl.abort or
tl.frame_start, and any of them in the clocks between the STS result and
the passed-on result drops both.

The AoA result of a frame is given in the following table.

===========  =======  =======================================================
Field        Bits     Meaning
===========  =======  =======================================================
PDOA         16       phase of port 1 less phase of port 0, less
                      AOA_CAL.PHASE, signed, 2^-16 cycle
ANGLE        16       angle of arrival, signed, 2^-16 cycle, within +-16,384
                      (+-90 degrees)
MAG0, MAG1   16 each  magnitude of the STS path's peak on port 0 and port 1,
                      in lag units divided by 64
AOA_CLIP     1        the sine of the angle was limited to +-1
AOA_INVALID  1        the frame gave no valid angle
===========  =======  =======================================================

AOA_INVALID is set in an AoA frame when N_seg is 1, when STS_FAIL is set
or when the lag of port O fails the STS threshold against port O's own
energy reference (AoA unit description, section 4.8). PDOA, ANGLE,
MAG0, MAG1 and AOA_CLIP are then zero. In an STS frame that is not an
AoA frame every field, AOA_INVALID included, is zero.

Port 1 lies at a distance d from port 0. A path that arrives at an angle
theta from broadside, positive toward the side of port 1, reaches port 1
first when theta is positive, and PDOA is then positive. With lambda the
carrier wavelength and PDOA in cycles, sin(theta) = PDOA lambda / d.
AOA_CFG.SPACING holds lambda / d as an unsigned 2.14 value, so half-wave
spacing is 2.0 (8000). The unit limits the sine to +-1 and sets AOA_CLIP
when it does.

AOA_CFG and AOA_CAL are read once per frame, in the clock of its STS
result. A write applies to every frame whose STS result comes after its
access clock.

5.12.3 Packet and RX_AOA
~~~~~~~~~~~~~~~~~~~~~~~~

The packet of an AoA frame carries ANGLE, AOA_CLIP and AOA_INVALID
(section 4). RX_AOA and RX_AOA_INFO hold PDOA, ANGLE, MAG0 and MAG1 of
the last STS packet, and RX_STS holds its AOA_INVALID and AOA_CLIP. They
are loaded with RX_STS, from the clock after the packet's
rx_evt.frame_done, and hold until the next STS packet. The packet of an
STS frame that is not an AoA frame loads zeros. A packet closed by an
abort loads zeros, with AOA_INVALID set when the frame is an AoA frame.
A frame that leaves no packet leaves the registers unchanged. PDOA, MAG0
and MAG1 are not in the packet.

5.12.4 Calibration
~~~~~~~~~~~~~~~~~~

AOA_CAL.PHASE is subtracted from the raw PDoA of every frame. It holds
the phase difference of the two receive chains, which a calibration run
measures with a source on broadside (theta = 0). The source should be in
line of sight and the frames should have four segments.

Software starts a run with a write of AOA_CAL_CTRL that sets START, with
LOG2N = n and LOAD. A START in access clock a starts the run in clock
a + 1, and STATUS.AOA_CAL_BUSY is set and AOA_CAL_RES.DONE clear from
clock a + 2. n and LOAD are latched at the start. Values of n from 9 to
15 act as 8, and the register reads back the value written. A write of
AOA_CAL_CTRL with START clear, or with the strobe of byte 0 low, changes
no run.

Every AoA result with AOA_INVALID clear that is passed on after the
clock of the start adds the unit phasor of its raw PDoA (before
AOA_CAL.PHASE is subtracted) to the run's sums. A result counts by the
clock in which it is passed on, so a frame that began before START
counts, and so does a frame that could not reserve its trailer. A
result dropped by an abort does not count. When 2^n results have
counted, the run completes a fixed number of clocks after the last of
them (AoA unit description, section 6). In the clock of completion:

* AOA_CAL_RES takes DONE, COHERENCE and MEAN;
* IRQ_STATUS.AOA_CAL_DONE is set;
* STATUS.AOA_CAL_BUSY is cleared;
* with LOAD latched, AOA_CAL.PHASE takes MEAN.

Each register shows its new value from the next clock. MEAN is the angle
of the sum of the phasors, and COHERENCE is 256 times the length of
their mean, limited to 255 (AoA unit description, section 5). Equal
phases give 255, and phases spread evenly round the circle give values
near 0. A run has no time-out. It lasts until its results have counted,
a new START or reset. Results that come after the last counted one and
before completion are not counted.

5.12.5 Requests that meet
~~~~~~~~~~~~~~~~~~~~~~~~~

The outcomes of requests that meet on the AoA state are given in the
following table. Access clock a is that of the write or read named in
the first column.

==========================================  ===================================================
Case                                        Outcome
==========================================  ===================================================
START during a run                          the run starts again in clock a + 1. Its count and
                                            sums are cleared, and n and LOAD are latched anew
START in access clock a and a result        the result does not count. The new run counts from
passed on in clock a + 1                    the next result
START in access clock a after the last      the completion is dropped, with no DONE, IRQ or
counted result, when the run completes in   LOAD, and the new run starts in clock a + 1
clock a + 1 or later
START in access clock a when the run        the completion takes effect, and DONE is cleared
completes in clock a                        again from clock a + 2. IRQ_STATUS.AOA_CAL_DONE
                                            stays set
a write to AOA_CAL in the clock of a        the LOAD wins and the written value is lost
completion with LOAD
a write to AOA_CFG or AOA_CAL during an     the frame uses the value of the clock of its STS
AoA frame                                   result, which includes every write whose access
                                            clock is earlier
ABORT during an AoA receive frame after     o_ant_sel is on R from clock a + 1. The packet is
its SFD and before the passed-on result,    closed at once with ABORTED, STS_FAIL and
also after the STS check has ended          AOA_INVALID and zero fields, RX_V does not advance,
                                            RX_STS and RX_AOA are loaded from the packet and
                                            no run counts the frame
a result in the clock of rx_cmd.abort       the result is not passed on, with the outcome of the
                                            row above
a TX start accepted during an AoA receive   the receive frame is aborted as in the rows above.
frame                                       o_ant_sel is on the bank's port from clock a + 1,
                                            so the transmit frame is sent on it
ABORT during an AoA receive frame after     the packet is closed with ABORTED and keeps the
the passed-on result and before its packet  STS result, so RX_V keeps the advance of a frame
is written                                  that passed. The AoA fields are zero with
                                            AOA_INVALID
a commit requested during an AoA frame      it waits for the end of the frame (5.4), so
                                            AOA_MODE, STS_SEG and ANT_SEL never change within
                                            a frame
a read of RX_STS, RX_AOA or RX_AOA_INFO in  the fields of the earlier packet
the clock of rx_evt.frame_done
a read of STATUS, AOA_CAL_RES or AOA_CAL    the values before the completion
in the clock of a completion
reset                                       the run ends, and DONE, the sums and every AoA
                                            register return to their reset values. A frame in
                                            progress ends as in section 2, and o_ant_sel
                                            follows the reset bank
==========================================  ===================================================
