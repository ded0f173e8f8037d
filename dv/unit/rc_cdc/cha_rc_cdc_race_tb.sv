// Fabric crossing entry race testbench

module cha_rc_cdc_race_tb;

  cha_rc_cdc_tb #(
      .ENTRY_CASES(1'b1),
      .NAME       ("cha_rc_cdc_race_tb")
  ) u_tb ();

endmodule
