// single-clock stand-ins: a gate passes its enable as the pulse of the next clk_sys edge, and
// the mux stays on clk_sys
module wtn_clk_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic gclk
);

  logic unused;

  assign unused = clk;
  assign gclk   = en | test_en;

endmodule

module wtn_clk_gate_fall (
    input  logic clk,
    input  logic en,
    output logic gclk
);

  logic unused;

  assign unused = clk;
  assign gclk   = en;

endmodule

module wtn_clk_or (
    input  logic clk_a,
    input  logic clk_b,
    output logic clk_out
);

  assign clk_out = clk_a | clk_b;

endmodule

module wtn_clk_mux (
    input  logic clk_a,
    input  logic clk_a_n,
    input  logic rst_a,
    input  logic clk_b,
    input  logic rst_b_n,
    input  logic rst_b_a,
    input  logic sel_b,
    input  logic force_a,
    output logic clk_out,
    output logic open_a,
    output logic open_b,
    output logic on_b,
    output logic edge_b
);

  logic unused;

  assign unused = ^{clk_a_n, rst_a, clk_b, rst_b_n, rst_b_a, sel_b, force_a};
  assign clk_out = clk_a;
  assign open_a = 1'b1;
  assign open_b = 1'b0;
  assign on_b = 1'b0;
  assign edge_b = 1'b0;

endmodule
