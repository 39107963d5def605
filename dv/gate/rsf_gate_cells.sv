// INVERTERS AND BUFFERS
module INVx1_ASAP7_75t_R (output Y, input A);
  assign Y = ~A;
endmodule
module INVx2_ASAP7_75t_R (output Y, input A);
  assign Y = ~A;
endmodule
module INVx3_ASAP7_75t_R (output Y, input A);
  assign Y = ~A;
endmodule
module INVx4_ASAP7_75t_R (output Y, input A);
  assign Y = ~A;
endmodule
module INVx5_ASAP7_75t_R (output Y, input A);
  assign Y = ~A;
endmodule
module INVx6_ASAP7_75t_R (output Y, input A);
  assign Y = ~A;
endmodule
module BUFx2_ASAP7_75t_R (output Y, input A);
  assign Y = A;
endmodule
module BUFx3_ASAP7_75t_R (output Y, input A);
  assign Y = A;
endmodule
module BUFx4_ASAP7_75t_R (output Y, input A);
  assign Y = A;
endmodule
module BUFx4f_ASAP7_75t_R (output Y, input A);
  assign Y = A;
endmodule
module BUFx5_ASAP7_75t_R (output Y, input A);
  assign Y = A;
endmodule
module BUFx6f_ASAP7_75t_R (output Y, input A);
  assign Y = A;
endmodule
module BUFx8_ASAP7_75t_R (output Y, input A);
  assign Y = A;
endmodule
module BUFx12f_ASAP7_75t_R (output Y, input A);
  assign Y = A;
endmodule
module TIEHIx1_ASAP7_75t_R (output H);
  assign H = 1'b1;
endmodule
module TIELOx1_ASAP7_75t_R (output L);
  assign L = 1'b0;
endmodule

// AND, OR AND THEIR INVERSES
module AND2x2_ASAP7_75t_R (output Y, input A, B);
  assign Y = A & B;
endmodule
module AND2x4_ASAP7_75t_R (output Y, input A, B);
  assign Y = A & B;
endmodule
module AND3x1_ASAP7_75t_R (output Y, input A, B, C);
  assign Y = A & B & C;
endmodule
module AND3x2_ASAP7_75t_R (output Y, input A, B, C);
  assign Y = A & B & C;
endmodule
module AND3x4_ASAP7_75t_R (output Y, input A, B, C);
  assign Y = A & B & C;
endmodule
module AND4x1_ASAP7_75t_R (output Y, input A, B, C, D);
  assign Y = A & B & C & D;
endmodule
module AND4x2_ASAP7_75t_R (output Y, input A, B, C, D);
  assign Y = A & B & C & D;
endmodule
module AND5x1_ASAP7_75t_R (output Y, input A, B, C, D, E);
  assign Y = A & B & C & D & E;
endmodule
module AND5x2_ASAP7_75t_R (output Y, input A, B, C, D, E);
  assign Y = A & B & C & D & E;
endmodule
module NAND2x1_ASAP7_75t_R (output Y, input A, B);
  assign Y = ~(A & B);
endmodule
module NAND2x2_ASAP7_75t_R (output Y, input A, B);
  assign Y = ~(A & B);
endmodule
module NAND3x1_ASAP7_75t_R (output Y, input A, B, C);
  assign Y = ~(A & B & C);
endmodule
module NAND3x2_ASAP7_75t_R (output Y, input A, B, C);
  assign Y = ~(A & B & C);
endmodule
module OR2x2_ASAP7_75t_R (output Y, input A, B);
  assign Y = A | B;
endmodule
module OR2x4_ASAP7_75t_R (output Y, input A, B);
  assign Y = A | B;
endmodule
module OR3x1_ASAP7_75t_R (output Y, input A, B, C);
  assign Y = A | B | C;
endmodule
module OR3x2_ASAP7_75t_R (output Y, input A, B, C);
  assign Y = A | B | C;
endmodule
module OR3x4_ASAP7_75t_R (output Y, input A, B, C);
  assign Y = A | B | C;
endmodule
module OR4x1_ASAP7_75t_R (output Y, input A, B, C, D);
  assign Y = A | B | C | D;
endmodule
module OR4x2_ASAP7_75t_R (output Y, input A, B, C, D);
  assign Y = A | B | C | D;
endmodule
module OR5x1_ASAP7_75t_R (output Y, input A, B, C, D, E);
  assign Y = A | B | C | D | E;
endmodule
module OR5x2_ASAP7_75t_R (output Y, input A, B, C, D, E);
  assign Y = A | B | C | D | E;
endmodule
module NOR2x1_ASAP7_75t_R (output Y, input A, B);
  assign Y = ~(A | B);
endmodule
module NOR2x2_ASAP7_75t_R (output Y, input A, B);
  assign Y = ~(A | B);
endmodule
module NOR3x1_ASAP7_75t_R (output Y, input A, B, C);
  assign Y = ~(A | B | C);
endmodule
module NOR3x2_ASAP7_75t_R (output Y, input A, B, C);
  assign Y = ~(A | B | C);
endmodule

// EXCLUSIVE OR AND MAJORITY
module XOR2x1_ASAP7_75t_R (output Y, input A, B);
  assign Y = A ^ B;
endmodule
module XOR2x2_ASAP7_75t_R (output Y, input A, B);
  assign Y = A ^ B;
endmodule
module XNOR2x1_ASAP7_75t_R (output Y, input A, B);
  assign Y = ~(A ^ B);
endmodule
module XNOR2x2_ASAP7_75t_R (output Y, input A, B);
  assign Y = ~(A ^ B);
endmodule
module MAJx2_ASAP7_75t_R (output Y, input A, B, C);
  assign Y = (A & B) | (A & C) | (B & C);
endmodule

// AND-OR
module AO21x1_ASAP7_75t_R (output Y, input A1, A2, B);
  assign Y = (A1 & A2) | B;
endmodule
module AO21x2_ASAP7_75t_R (output Y, input A1, A2, B);
  assign Y = (A1 & A2) | B;
endmodule
module AO22x1_ASAP7_75t_R (output Y, input A1, A2, B1, B2);
  assign Y = (A1 & A2) | (B1 & B2);
endmodule
module AO22x2_ASAP7_75t_R (output Y, input A1, A2, B1, B2);
  assign Y = (A1 & A2) | (B1 & B2);
endmodule
module AO211x2_ASAP7_75t_R (output Y, input A1, A2, B, C);
  assign Y = (A1 & A2) | B | C;
endmodule
module AO221x1_ASAP7_75t_R (output Y, input A1, A2, B1, B2, C);
  assign Y = (A1 & A2) | (B1 & B2) | C;
endmodule
module AO222x2_ASAP7_75t_R (output Y, input A1, A2, B1, B2, C1, C2);
  assign Y = (A1 & A2) | (B1 & B2) | (C1 & C2);
endmodule
module AO31x2_ASAP7_75t_R (output Y, input A1, A2, A3, B);
  assign Y = (A1 & A2 & A3) | B;
endmodule
module AO32x1_ASAP7_75t_R (output Y, input A1, A2, A3, B1, B2);
  assign Y = (A1 & A2 & A3) | (B1 & B2);
endmodule
module AO33x2_ASAP7_75t_R (output Y, input A1, A2, A3, B1, B2, B3);
  assign Y = (A1 & A2 & A3) | (B1 & B2 & B3);
endmodule
module AOI21x1_ASAP7_75t_R (output Y, input A1, A2, B);
  assign Y = ~((A1 & A2) | B);
endmodule
module AOI22x1_ASAP7_75t_R (output Y, input A1, A2, B1, B2);
  assign Y = ~((A1 & A2) | (B1 & B2));
endmodule
module AOI211x1_ASAP7_75t_R (output Y, input A1, A2, B, C);
  assign Y = ~((A1 & A2) | B | C);
endmodule
module AOI221x1_ASAP7_75t_R (output Y, input A1, A2, B1, B2, C);
  assign Y = ~((A1 & A2) | (B1 & B2) | C);
endmodule

// OR-AND
module OA21x2_ASAP7_75t_R (output Y, input A1, A2, B);
  assign Y = (A1 | A2) & B;
endmodule
module OA22x2_ASAP7_75t_R (output Y, input A1, A2, B1, B2);
  assign Y = (A1 | A2) & (B1 | B2);
endmodule
module OA211x2_ASAP7_75t_R (output Y, input A1, A2, B, C);
  assign Y = (A1 | A2) & B & C;
endmodule
module OA221x2_ASAP7_75t_R (output Y, input A1, A2, B1, B2, C);
  assign Y = (A1 | A2) & (B1 | B2) & C;
endmodule
module OA222x2_ASAP7_75t_R (output Y, input A1, A2, B1, B2, C1, C2);
  assign Y = (A1 | A2) & (B1 | B2) & (C1 | C2);
endmodule
module OA31x2_ASAP7_75t_R (output Y, input A1, A2, A3, B1);
  assign Y = (A1 | A2 | A3) & B1;
endmodule
module OA33x2_ASAP7_75t_R (output Y, input A1, A2, A3, B1, B2, B3);
  assign Y = (A1 | A2 | A3) & (B1 | B2 | B3);
endmodule
module OAI21x1_ASAP7_75t_R (output Y, input A1, A2, B);
  assign Y = ~((A1 | A2) & B);
endmodule
module OAI22x1_ASAP7_75t_R (output Y, input A1, A2, B1, B2);
  assign Y = ~((A1 | A2) & (B1 | B2));
endmodule

// FLOPS
module DFFHQx4_ASAP7_75t_R (output logic Q, input D, CLK);
  always_ff @(posedge CLK) Q <= D;
endmodule

// Set and reset act on their falling edges, so the model differs from the library only while
// both are low together. The netlists tie one of the two high.
module DFFASRHQNx1_ASAP7_75t_R (output logic QN, input D, RESETN, SETN, CLK);
  always_ff @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end
endmodule
