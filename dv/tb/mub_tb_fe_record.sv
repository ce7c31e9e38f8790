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

  // One line per clock: the index of lane 0, then re and im of each lane.
  // B is reset before every frame, so the index starts again at each frame.
  always @(posedge tb_targets.u_dev_b.u_dut.u_fe.i_clk) begin
    mub_smp_s smp;
    smp = tb_targets.u_dev_b.u_dut.u_fe.o_smp;
    if (fd != 0 && smp.valid)
      $fwrite(fd, "%0d %0d %0d %0d %0d %0d %0d\n", smp.idx, smp.s[0].re, smp.s[0].im,
              smp.s[1].re, smp.s[1].im, smp.s[2].re, smp.s[2].im);
  end

  final if (fd != 0) $fclose(fd);

endmodule

bind tb_targets mub_tb_fe_record u_fe_record ();
