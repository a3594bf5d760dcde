// Cache tracker pick functions

// This file is included inside a module body, once per module, so it has no include guard.
// The including module defines Trackers and IndexWidth.

typedef struct packed {
  logic                  valid;
  logic [IndexWidth-1:0] index;
} pick_t;

// Pick round robin after the last grant
function automatic pick_t round_robin(logic [Trackers-1:0] request, logic [IndexWidth-1:0] last);
  pick_t above;
  pick_t any;
  above = '0;
  any   = '0;
  for (int i = Trackers - 1; i >= 0; i--) begin
    if (request[i]) begin
      if (IndexWidth'(i) > last) above = '{valid: 1'b1, index: IndexWidth'(i)};
      any = '{valid: 1'b1, index: IndexWidth'(i)};
    end
  end
  return above.valid ? above : any;
endfunction

// Find the lowest set bit
function automatic logic [Trackers-1:0] lowest_one(logic [Trackers-1:0] request);
  logic [Trackers-1:0] below;
  below = request << 1;
  for (int shift = 1; shift < Trackers; shift = shift * 2) below = below | (below << shift);
  return request & ~below;
endfunction

// Encode a one-hot vector
function automatic logic [IndexWidth-1:0] onehot_index(logic [Trackers-1:0] onehot);
  logic [IndexWidth-1:0] index;
  index = '0;
  for (int i = 0; i < Trackers; i++) begin
    if (onehot[i]) index = index | IndexWidth'(i);
  end
  return index;
endfunction
