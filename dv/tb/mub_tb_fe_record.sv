// =============================================================================
// mub_tb_fe_record.sv : front-end output record of device B
// =============================================================================

module mub_tb_fe_record;

  timeunit 1ns;
  timeprecision 1ps;

  import mub_pkg::*;

  int    fd = 0;
  string path;

  initial begin
    if ($value$plusargs("fe_record=%s", path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "cannot open %s", path);
    end
  end

  // One line per clock: the index of lane 0, re and im of each lane, the NCO
  // phase of each lane and the DC estimate of each rail that the samples
  // took. B is reset before every frame, so the index starts again at each
  // frame. The phases and estimates are delayed here to the output, four
  // and six clocks, as the front end's pipeline delays the samples.
  localparam int PHASE_DELAY = 4;
  localparam int DC_DELAY = 6;

  logic [31:0] phase_hist[PHASE_DELAY+1][3];
  logic signed [9:0] dc_hist[DC_DELAY+1][2];

  always @(posedge tb_targets.u_dev_b.u_dut.u_fe.i_clk) begin
    mub_smp_s smp;
    smp = tb_targets.u_dev_b.u_dut.u_fe.o_smp;
    for (int k = PHASE_DELAY; k > 0; k--) phase_hist[k] = phase_hist[k-1];
    for (int k = DC_DELAY; k > 0; k--) dc_hist[k] = dc_hist[k-1];
    for (int lane = 0; lane < 3; lane++)
      phase_hist[0][lane] = tb_targets.u_dev_b.u_dut.u_fe.u_nco.phase_p1[lane];
    dc_hist[0][0] = tb_targets.u_dev_b.u_dut.u_fe.u_dc_re.dc_r;
    dc_hist[0][1] = tb_targets.u_dev_b.u_dut.u_fe.u_dc_im.dc_r;
    if (fd != 0 && smp.valid)
      $fwrite(fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", smp.idx, smp.s[0].re,
              smp.s[0].im, smp.s[1].re, smp.s[1].im, smp.s[2].re, smp.s[2].im,
              phase_hist[PHASE_DELAY][0], phase_hist[PHASE_DELAY][1],
              phase_hist[PHASE_DELAY][2], dc_hist[DC_DELAY][0], dc_hist[DC_DELAY][1]);
  end

  final if (fd != 0) $fclose(fd);

endmodule

bind tb_targets mub_tb_fe_record u_fe_record ();
