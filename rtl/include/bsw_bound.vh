// Answer bound of the checkers

// One walk attempt of Sv48 over Sv48x4, 24 reads and 7 AtomicCompares (Twalk)
function automatic longint bsw_walk_bound(input longint lat_read, input longint lat_atomic,
                                          input longint lat_pmp, input longint fence_latency);
  bsw_walk_bound = 24 * (lat_pmp + 2 * lat_read + 8) +
      7 * (lat_pmp + 2 * lat_atomic + fence_latency + 8);
endfunction

// Cycles from acceptance of a request to its presented response, for a cluster of
// num_harts harts and num_walk engines per slice
function automatic longint bsw_answer_bound(
    input longint num_harts, input longint num_walk, input longint lat_read,
    input longint lat_atomic, input longint lat_pmp, input longint core_stall,
    input longint fence_latency, input longint lost_compares);
  longint walk;
  longint misses;
  longint attempt;
  longint tries;

  // Count the misses ahead of one attempt in its slice
  walk = bsw_walk_bound(lat_read, lat_atomic, lat_pmp, fence_latency);
  misses = 4 * 2 * num_harts;
  attempt = ((misses - 1 + num_walk - 1) / num_walk + 1) * walk + 64;

  // Add every retry, the lost compares and the responses ahead in the port
  tries = BSW_RETRY_LIMIT + 4 * num_harts + 4 + 1;
  bsw_answer_bound = tries * attempt + lost_compares * walk + 16 * core_stall;
endfunction
