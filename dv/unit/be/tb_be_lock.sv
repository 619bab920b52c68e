// the smoke bench with the lock unit itself in place of the behavioural one
module tb_be_lock;

  tb_be_smoke u_smoke ();

endmodule
