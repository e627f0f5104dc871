// Delay generator at the large build.
module tb_delay_large;
  tb_delay_bench #(
      .Cfg(ubf_pkg::UBF_LARGE),
      .LongLine(2000)
  ) u_bench ();
endmodule
