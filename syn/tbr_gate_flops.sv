// In Verilator each sequential UDP of the platform's cell models becomes a
// clocked block with a blocking assignment to Q, so a flop whose D is another
// flop's Q takes the new value at the same edge whenever the writer is
// scheduled first. These models update Q with a nonblocking assignment.
// Icarus keeps the platform's models.

module DFFHQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);
  always_ff @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);
  always_ff @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);
  always_ff @(posedge CLK) QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);
  always_ff @(posedge CLK) Q <= D;
endmodule
