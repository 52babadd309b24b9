// Matched signal pair as an assertion, the gold value driving both sides
(* techmap_celltype = "$equiv" *)
module equiv_assert (
    input  A,
    input  B,
    output Y
);

  assign Y = A;

  always @* assert (A == B);

endmodule
