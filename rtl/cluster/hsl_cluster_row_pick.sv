// Lowest present row of a boundary column

module hsl_cluster_row_pick
  import hsl_pkg::*;
#(
    parameter int unsigned EntryWidth = 1
) (
    input  logic [   NumRows-1:0]                 present_i,
    input  logic [   NumRows-1:0][EntryWidth-1:0] entries_i,
    output logic                                  found_o,
    output logic [  RowWidth-1:0]                 row_o,
    output logic [    RowWidth:0]                 next_o,
    output logic [EntryWidth-1:0]                 entry_o
);

  `include "hsl_assert.svh"

  typedef struct packed {
    logic                  found;
    logic [RowWidth-1:0]   row;
    logic [RowWidth:0]     next;
    logic [EntryWidth-1:0] entry;
  } pick_t;

  // Pick in a tree of pairs, so the search stays shallow. Each leaf also carries its row plus one as
  // a constant, so the scans need no add after the search.
  pick_t [NumRows-1:0] pick;

  always_comb begin
    for (int row = 0; row < NumRows; row++) begin
      pick[row] = '{
          found: present_i[row],
          row: RowWidth'(row),
          next: (RowWidth + 1)'(row + 1),
          entry: entries_i[row]
      };
    end
    for (int width = NumRows / 2; width >= 1; width = width / 2) begin
      for (int index = 0; index < width; index++) begin
        pick[index] = pick[2*index].found ? pick[2*index] : pick[2*index+1];
      end
    end
  end

  // With no row present, give row 0 and its entry
  assign found_o = pick[0].found;
  assign row_o   = pick[0].found ? pick[0].row : '0;
  assign next_o  = pick[0].found ? pick[0].next : (RowWidth + 1)'(1);
  assign entry_o = pick[0].found ? pick[0].entry : entries_i[0];

  `HSL_ASSERT_INIT(RowsPowerOfTwo, NumRows == 2 ** RowWidth)

endmodule
