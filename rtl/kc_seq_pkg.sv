package kc_seq_pkg;
  import kc_pkg::*;

  typedef enum logic [3:0] {
    PhIdle,
    PhRun,
    PhFinal,
    PhNpdRow,
    PhRecipLo,
    PhRecipHi,
    PhEnd,
    PhDrain,
    PhSolve,
    PhSolution
  } kc_seq_phase_e;

  // root of a slot's current column, held until its residuals arrive
  typedef struct packed {
    logic [IdxW-1:0] col;
    logic [RecipW-1:0] recip;
    logic [SqrtW-1:0] root;
    logic signed [HalfExpW-1:0] half_exp;
  } kc_root_hold_t;

  localparam int unsigned RowCounts = 1 << OrderW;

  // lines of packed L held whole, or at all, by the first r rows
  function automatic logic [RowCounts-1:0][IdxW-1:0] line_counts(input bit partial);
    line_counts = '0;
    for (int rows = 0; rows <= MaxOrder; rows++) begin
      line_counts[rows] =
          IdxW'((rows * (rows + 1) + (partial ? BeatBytes - 1 : 0)) >> $clog2(BeatBytes));
    end
  endfunction

  localparam logic [RowCounts-1:0][IdxW-1:0] FullLines = line_counts(1'b0);
  localparam logic [RowCounts-1:0][IdxW-1:0] AllLines = line_counts(1'b1);

endpackage
