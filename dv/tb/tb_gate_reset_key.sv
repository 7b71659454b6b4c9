// the netlist holds no simulation copy of the reset synchronizer, which arms
// the testbench assertions, so the RTL one is placed beside it on the same pins
bind ep_bc ep_rst_sync u_reset_key (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no()
);
