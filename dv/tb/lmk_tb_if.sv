interface lmk_tb_if (
  input logic clk
);

  logic                 rst_n;
  logic [3:0]           fe_valid;
  logic [3:0][3:0]      fe_i;
  logic [3:0][3:0]      fe_q;
  logic [3:0][5:0]      fe_gain;
  logic [3:0]           irq;
  logic                 pps;
  logic [1:0]           events;    // event_i of the top; "event" is a keyword
  longint unsigned      cycle;     // posedges seen since time 0

  initial cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

endinterface
