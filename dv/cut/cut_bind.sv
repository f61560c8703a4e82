// Every fn_out change comes from a dom_clk[3] edge, so that clock samples all of them.
bind cut_top cut_hold_check u_hold_check (
    .clk    (dom_clk[3]),
    .hold_en(dom_hold_en),
    .fn_out (fn_out)
);
