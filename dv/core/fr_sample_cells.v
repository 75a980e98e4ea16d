// Generic gates and the scan cell onto cell names that kyupy's built-in library knows
module \$_NOT_ (
    input  wire A,
    output wire Y
);
  INV_X1 _TECHMAP_REPLACE_ (
      .I (A),
      .ZN(Y)
  );
endmodule

module \$_BUF_ (
    input  wire A,
    output wire Y
);
  BUF_X1 _TECHMAP_REPLACE_ (
      .I(A),
      .Z(Y)
  );
endmodule

module \$_AND_ (
    input  wire A,
    input  wire B,
    output wire Y
);
  AND2_X1 _TECHMAP_REPLACE_ (
      .A1(A),
      .A2(B),
      .Z (Y)
  );
endmodule

module \$_NAND_ (
    input  wire A,
    input  wire B,
    output wire Y
);
  NAND2_X1 _TECHMAP_REPLACE_ (
      .A1(A),
      .A2(B),
      .ZN(Y)
  );
endmodule

module \$_OR_ (
    input  wire A,
    input  wire B,
    output wire Y
);
  OR2_X1 _TECHMAP_REPLACE_ (
      .A1(A),
      .A2(B),
      .Z (Y)
  );
endmodule

module \$_NOR_ (
    input  wire A,
    input  wire B,
    output wire Y
);
  NOR2_X1 _TECHMAP_REPLACE_ (
      .A1(A),
      .A2(B),
      .ZN(Y)
  );
endmodule

module \$_XOR_ (
    input  wire A,
    input  wire B,
    output wire Y
);
  XOR2_X1 _TECHMAP_REPLACE_ (
      .A1(A),
      .A2(B),
      .Z (Y)
  );
endmodule

module \$_XNOR_ (
    input  wire A,
    input  wire B,
    output wire Y
);
  XNOR2_X1 _TECHMAP_REPLACE_ (
      .A1(A),
      .A2(B),
      .ZN(Y)
  );
endmodule

// the reset pin of the library scan cell is tied inactive
module fr_sample_scan_cell (
    input  wire clk,
    input  wire scan_en,
    input  wire scan_in,
    input  wire d,
    output wire q
);
  SDFFRNQ_X1 _TECHMAP_REPLACE_ (
      .D  (d),
      .RN (1'b1),
      .SE (scan_en),
      .SI (scan_in),
      .CLK(clk),
      .Q  (q)
  );
endmodule
