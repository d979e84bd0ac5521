// Second top of the gate-level smoke test: instance B of the testbench runs the RTL.
module gl_select;

  defparam tb_top.u_b.GATES = 0;

endmodule
