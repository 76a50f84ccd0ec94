// Answer bound of the checkers

// One walk attempt of Sv48 over Sv48x4, 24 reads and 7 AtomicCompares (Twalk)
function automatic longint bsw_walk_bound(input longint lat_read, input longint lat_atomic,
                                          input longint lat_pmp, input longint fence_latency);
  bsw_walk_bound = 24 * (lat_pmp + 2 * lat_read + 8) +
      7 * (lat_pmp + 2 * lat_atomic + fence_latency + 8);
endfunction

// Cycles from acceptance of a request to its presented response, for num_harts harts,
// num_walk engines and mshr_entries MSHR entries per slice, when one walk takes at most walk
// cycles
function automatic longint bsw_answer_walk_bound(
    input longint num_harts, input longint num_walk, input longint mshr_entries, input longint walk,
    input longint core_stall, input longint lost_compares);
  longint num_l1;
  longint attempt;
  longint tries;

  // Bound one attempt by the walks that can take an MSHR entry or issue first
  num_l1 = 2 * num_harts;
  attempt = ((num_l1 + 8 + num_walk - 1) / num_walk +
             2 * ((mshr_entries + num_walk - 1) / num_walk) + 2) * walk + 386;

  // Add every retry and the lost compares, twice for a wait on an L1 miss slot
  tries = BSW_RETRY_LIMIT + 4 * num_harts + 4 + 1;
  bsw_answer_walk_bound = 2 * (tries * attempt + lost_compares * walk) + 16 * core_stall;
endfunction

// The same bound from the system limits
function automatic longint bsw_answer_bound(
    input longint num_harts, input longint num_walk, input longint mshr_entries,
    input longint lat_read, input longint lat_atomic, input longint lat_pmp,
    input longint core_stall, input longint fence_latency, input longint lost_compares);
  bsw_answer_bound = bsw_answer_walk_bound(
      num_harts,
      num_walk,
      mshr_entries,
      bsw_walk_bound(
          lat_read, lat_atomic, lat_pmp, fence_latency
      ),
      core_stall,
      lost_compares
  );
endfunction
