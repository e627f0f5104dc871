// Delay generator at the small build.
module tb_delay_small;
  tb_delay_bench #(
      .Cfg(ubf_pkg::UBF_SMALL),
      .LongLine(32767)
  ) u_bench ();
endmodule
