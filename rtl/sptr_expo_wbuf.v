// Searchable write buffer in front of a one-port RAM, drained oldest first.
module sptr_expo_wbuf #(
    parameter KEY_W  = 12,
    parameter DATA_W = 129,
    parameter DEPTH  = 1
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              push,
    input  wire [ KEY_W-1:0] push_key,
    input  wire [DATA_W-1:0] push_data,
    input  wire              pop,         // head written to the RAM in this cycle
    output wire              head_valid,
    output wire [ KEY_W-1:0] head_key,
    output wire [DATA_W-1:0] head_data,
    input  wire [ KEY_W-1:0] find_key,
    output reg               find_hit,
    output reg  [DATA_W-1:0] find_data
);

  localparam LEVEL_W = $clog2(DEPTH + 1);
  localparam [LEVEL_W-1:0] LEVEL_ONE = 1;
  localparam [LEVEL_W-1:0] LEVEL_ZERO = 0;

  // OCCUPANCY
  // Entry 0 is the oldest. A push in the cycle of a pop takes the slot freed by the shift.
  reg  [LEVEL_W-1:0] level;
  wire [LEVEL_W-1:0] push_count;
  wire [LEVEL_W-1:0] pop_count;
  wire [LEVEL_W-1:0] push_slot;

  assign push_count = push ? LEVEL_ONE : LEVEL_ZERO;
  assign pop_count  = pop ? LEVEL_ONE : LEVEL_ZERO;
  assign push_slot  = level - pop_count;
  assign head_valid = level != LEVEL_ZERO;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level <= LEVEL_ZERO;
    end else begin
      level <= level + push_count - pop_count;
    end
  end

  // ENTRIES
  reg [KEY_W-1:0] entry_key[0:DEPTH-1];
  reg [DATA_W-1:0] entry_data[0:DEPTH-1];
  wire [DEPTH-1:0] entry_valid;

  genvar slot;
  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_entry
      localparam [LEVEL_W-1:0] SLOT = slot;

      assign entry_valid[slot] = level > SLOT;

      if (slot + 1 < DEPTH) begin : g_shift
        always @(posedge clk) begin
          if (push && push_slot == SLOT) begin
            entry_key[slot]  <= push_key;
            entry_data[slot] <= push_data;
          end else if (pop) begin
            entry_key[slot]  <= entry_key[slot+1];
            entry_data[slot] <= entry_data[slot+1];
          end
        end
      end else begin : g_last
        always @(posedge clk) begin
          if (push && push_slot == SLOT) begin
            entry_key[slot]  <= push_key;
            entry_data[slot] <= push_data;
          end
        end
      end
    end
  endgenerate

  assign head_key  = entry_key[0];
  assign head_data = entry_data[0];

  // SEARCH
  // Every entry is compared at once and the newest match wins.
  integer entry;

  always @(*) begin
    find_hit  = 1'b0;
    find_data = entry_data[0];
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (entry_valid[entry] && entry_key[entry] == find_key) begin
        find_hit  = 1'b1;
        find_data = entry_data[entry];
      end
    end
  end

endmodule
