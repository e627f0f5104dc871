// Delay generator at the proof build, where twelve slots of each lane are idle.
module tb_delay_proof;
  tb_delay_bench #(
      .Cfg(ubf_pkg::UBF_PROOF),
      .LongLine(32767)
  ) u_bench ();
endmodule
