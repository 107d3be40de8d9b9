// Port checks of the hardware clock

bind gi_phc gi_phc_props u_phc_props (
  .clk   (clk),
  .rst_n (rst_n),
  .cfg   (cfg),
  .cmd   (cmd),
  .status(status)
);
