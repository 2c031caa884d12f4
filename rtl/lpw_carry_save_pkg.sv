package lpw_carry_save_pkg;

  // Rows are wide enough for any product of two 32-bit operands. Every bit of a result depends
  // only on the bits at or below it, so a caller keeps the low bits of its own width and
  // synthesis removes the rest.
  localparam int unsigned RowWidth = 64;
  localparam int unsigned MultiplicandWidth = 32;
  localparam int unsigned CoordinateWidth = 12;
  localparam int unsigned TreeRows = CoordinateWidth + 1;

  typedef logic [RowWidth-1:0] row_t;
  typedef row_t [1:0] rows_t;
  typedef row_t [TreeRows-1:0] tree_t;

  // three rows to two, bit by bit
  function automatic rows_t compress(input row_t a, input row_t b, input row_t c);
    compress[0] = a ^ b ^ c;
    compress[1] = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  // thirteen rows to two in five levels, unused rows zero
  function automatic rows_t reduce(input tree_t row);
    rows_t [3:0] first;
    rows_t [2:0] second;
    rows_t [1:0] third;
    rows_t fourth;
    for (int k = 0; k < 4; k++) begin
      first[k] = compress(row[3*k], row[3*k+1], row[3*k+2]);
    end
    second[0] = compress(first[0][0], first[0][1], first[1][0]);
    second[1] = compress(first[1][1], first[2][0], first[2][1]);
    second[2] = compress(first[3][0], first[3][1], row[TreeRows-1]);
    third[0] = compress(second[0][0], second[0][1], second[1][0]);
    third[1] = compress(second[1][1], second[2][0], second[2][1]);
    fourth = compress(third[0][0], third[0][1], third[1][0]);
    reduce = compress(fourth[0], fourth[1], third[1][1]);
  endfunction

  // An unsigned multiplicand times a signed coordinate as two rows. The sign bit's row is
  // negative, so it holds the complement of the multiplicand, and the last row adds the one
  // that completes the negation.
  function automatic rows_t coordinate_rows(input logic [MultiplicandWidth-1:0] multiplicand,
                                            input logic signed [CoordinateWidth-1:0] coordinate);
    tree_t row;
    for (int i = 0; i < CoordinateWidth - 1; i++) begin
      row[i] = coordinate[i] ? RowWidth'(multiplicand) << i : '0;
    end
    row[CoordinateWidth-1] = coordinate[CoordinateWidth-1] ?
        RowWidth'($signed({1'b1, ~multiplicand})) << (CoordinateWidth - 1) : '0;
    row[CoordinateWidth] = RowWidth'(coordinate[CoordinateWidth-1]) << (CoordinateWidth - 1);
    coordinate_rows = reduce(row);
  endfunction

endpackage
