// ============================================================================
// sit_model.h : Situla-SD reference model, DPI-C interface
// ============================================================================
//
// Every time argument is the block's own cycle counter (0 in the first cycle
// after the synchronized reset release). Calls must come in non-decreasing
// cycle order. The model advances its own time to the cycle of each call
// before acting on it, so a testbench that calls sit_model_out_cycle in
// every cycle keeps the model in lock step with the design.
//
// Input vectors are 32-bit words, least significant word first, as the
// simulator passes a packed bit vector (svBitVecVal).
//
// ============================================================================
// Calling order within a cycle
// ============================================================================
//
// An APB access is passed in its setup cycle s. A commit is checked with the
// pending flag and SYMBOL of cycle s + 1 and checked again with SYMBOL of
// s + 2, so the pslverr returned in cycle s is foreseen from what the model
// knows then. A symbol start passed after the commit in cycle s, or one that
// transfers in s + 1, can overturn it; the model then counts one assumed
// prediction and says so in sit_model_note(). sit_model_apb_response, called
// in the cycle in which PREADY is seen, gives the final completion cycle and
// pslverr of every access.
//
// sit_model_admit_cycle_ok must be called in every cycle in which a symbol
// start is offered, because the HOLD counter is counted from these calls.
//
// ============================================================================
// Limits
// ============================================================================
//
// Where the specification leaves a rule open, the model uses the reading
// listed by sit_model_limits(), one line per rule. At the time of writing:
// a complete matrix stays in the ingress channel FIFO until its column 3
// beat transfers to the QRD; the first apply after reset writes applied
// slot 0; s_axis_tready of channel beats and of data beats without sos is
// not predicted; the room rule takes V as 8, the DATA_FIFO_VECTORS of both
// configurations, because init does not pass it; a channel matrix with a
// subcarrier index at or above NUM_SUBCARRIERS is kept at that index; an
// end token waits for wr_ready like a matrix result; a lane result due while
// the previous one of its lane waits is offered after it; a lane takes its
// label tables at the load; K-best metrics are kept by level and bit rather
// than in the beat layout; K outside 1 to 16 is searched as the nearest
// bound. The environment
// variable SIT_MODEL_TRACE (1 or 2) prints
// the model's symbol, channel and search events.

#ifndef SIT_MODEL_H
#define SIT_MODEL_H

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

// ============================================================================
// Lifecycle
// ============================================================================

// Build a model for one configuration; also resets it
void sit_model_init(int num_engines, int num_subcarriers, int queue_depth,
                    int rob_depth, int rob_slack);

// Number of K-best lanes (CFG.NUM_LANES), 1 until set. Call it right after
// sit_model_init, before any other call, because it resets every model.
void sit_model_set_lanes(int num_lanes);

// Same as a reset of the block: descriptors, banks, vectors and counters
void sit_model_reset(void);

// ============================================================================
// APB
// ============================================================================

// Returns the expected pslverr (0 or 1)
int sit_model_apb_write(int cycle, int addr, int data, int strb);

// Returns the expected pslverr; *data gets the expected read data
int sit_model_apb_read(int cycle, int addr, int* data);

// Completion of the last access passed above: returns the expected number
// of cycles from its setup cycle s to PREADY (1, or for a commit 2 after a
// failed check in s + 1, 3 after a failed check in s + 2 and 85 when it is
// accepted) and sets *slverr. The answer is final from cycle s + 2 on.
int sit_model_apb_response(int cycle, int* slverr);

// ============================================================================
// Input stream
// ============================================================================

// Every input beat that transferred, in order; tdata holds 256 bits
void sit_model_in_beat(int cycle, const svBitVecVal* tdata, int tuser);

// 1 if a symbol-start beat offered in this cycle passes the admission rules
int sit_model_admit_cycle_ok(int cycle, int tuser);

// 1 if a data beat without sos offered in this cycle would transfer, for a
// bench that drives the model without the design. It is the model's reading
// of the input rule, which no test compares with the design.
int sit_model_data_ready(int cycle);

// ============================================================================
// Output stream
// ============================================================================

// Every cycle: the observed m_axis tvalid and tready
void sit_model_out_cycle(int cycle, int tvalid, int tready);

// Next expected output beat in order: 384 LLR bits, TUSER, TLAST and the
// cycle in which it must first be shown. Returns 0 when none is known yet.
// A beat is known from the first call for the cycle in which it is shown,
// so a testbench that calls sit_model_out_cycle in cycle t and then pops
// when tvalid rises gets the beat of cycle t.
int sit_model_out_pop(svBitVecVal* tdata, int* tuser, int* tlast,
                      int* t_show);

// Number of beats not yet popped: those already known and those of every
// admitted slot still to be shown (dropped symbols excluded)
int sit_model_pending(void);

// ============================================================================
// Statistics and helpers
// ============================================================================

// Vectors searched, vectors whose unlimited-budget decision was compared
// against the exhaustive ML search, and search passes in total
void sit_model_stats(int* vectors, int* ml_checked, int* passes_total);

// Vectors whose unlimited-budget decision differed from exhaustive ML
int sit_model_ml_mismatches(void);

// Predictions that depend on a latency the model had to assume
int sit_model_assumed(void);

// One line per open limit of the model; returns a static string
const char* sit_model_limits(void);

// Last diagnostic message (empty if none); returns a static string
const char* sit_model_note(void);

// Event counter value as the model counts it (index as in sit_counter_e)
int sit_model_counter(int index);

// Budget pulses issued to busy contexts, in total and most in one cycle
void sit_model_budget_pulses(int* total, int* most_in_one_cycle);

// Searches ended since the reset: finished, stopped by a deadline or by the
// budget, and the stopped ones by search phase (a hard search is in phase 1)
void sit_model_search_ends(int* finished, int* deadline, int* budget,
                           int* stopped_phase1, int* stopped_phase2);

// Yield stops decided since the reset, and the searches they ended (a
// search that a deadline pulse reaches first ends by the deadline)
void sit_model_yields(int* yields, int* yield_stops);

// Channel results written into a bank after a later upload started there,
// which the input section rules out
int sit_model_stale_writes(void);

// With enable set, every prepared vector is also searched without any stop,
// and the hard bits of that leaf are kept for sit_model_reference_bits
void sit_model_keep_reference(int enable);

// Unlimited-search hard bits of a vector (48 bits, one per LLR byte, 1 for
// a negative LLR); returns 0 if the vector was never prepared. Each vector
// is returned once.
int sit_model_reference_bits(int sym_idx, int vec_idx, svBitVecVal* bits);

// With enable set, a second model takes every later call with the budget
// policy of CFG forced to unlimited. It must be set right after a reset,
// before any APB access or beat, so that both models see the same history.
void sit_model_shadow_unlimited(int enable);

// Output beat of that second model for a vector, shown at the same slot:
// bits as for sit_model_reference_bits and its erasure flag; returns 0 if
// the beat was not shown yet. Each beat is returned once.
int sit_model_shadow_bits(int sym_idx, int vec_idx, svBitVecVal* bits,
                          int* erased);

// Adds a further model that takes every later call with the LLR register
// (scale and clip) written as llr_word instead and the bits of cfg_set set
// in every CFG write; returns its index. It must be added right after a
// reset, before any APB access or beat. With cfg_set not zero it keeps its
// own unstopped-search reference.
int sit_model_variant_add(int llr_word, int cfg_set);

// Reference bits of a further model, as for sit_model_reference_bits
int sit_model_variant_reference_bits(int index, int sym_idx, int vec_idx,
                                     svBitVecVal* bits);

// Output beat of a further model, as for sit_model_shadow_bits
int sit_model_variant_bits(int index, int sym_idx, int vec_idx,
                           svBitVecVal* bits, int* erased);

// Search ends of a further model, as for sit_model_search_ends
void sit_model_variant_ends(int index, int* finished, int* deadline,
                            int* budget, int* stopped_phase1,
                            int* stopped_phase2);

// Yield stops of a further model, as for sit_model_yields
void sit_model_variant_yields(int index, int* yields, int* yield_stops);

// Adds a further model that takes every later call with the BUDGET field of
// every CFG write replaced by policy (0 to 3) and every other register as
// written; returns its index for the sit_model_variant_ functions. It must
// be added right after a reset, before any APB access or beat. With policy
// 2 it gives the default-budget depth-first search of a K-best stimulus,
// under the CAP and POOL values that the stimulus wrote.
int sit_model_variant_add_policy(int policy);

// K-best results produced by the lanes since the reset; of these, the ones
// whose vector had an unstopped-search reference (sit_model_keep_reference)
// and the ones whose hard bits differ from it; and lane results that came
// due while the previous result of their lane still waited on its port
void sit_model_kbest_stats(int* results, int* checked, int* differ,
                           int* overruns);

// With k from 1 to 16, every prepared vector is also searched by the K-best
// search with that K, whatever its policy, and the hard bits are kept for
// sit_model_kbest_reference_bits; 0 turns it off
void sit_model_keep_kbest_reference(int k);

// K-best hard bits of a vector, as for sit_model_reference_bits
int sit_model_kbest_reference_bits(int sym_idx, int vec_idx, svBitVecVal* bits);

// With enable set, every erasure result that leaves the erasure queue of the
// dispatch unit from then on is recorded
void sit_model_log_erasures(int enable);

// Recorded erasure result index, in the order they left the queue: its
// slot, its kind (1 for a channel erasure, 0 for a late one), the decision
// cycle at the head, the cycle in which it left the queue and the cycle in
// which its beat 0 transferred to the LLR unit (0 until then). Returns 0
// past the last record.
int sit_model_erasure_record(int index, int* slot, int* chan_bad, int* decided,
                             int* sent, int* taken);

// Trace level: 0 silent, 1 symbols and errors, 2 every vector
void sit_model_trace(int level);

// QRD of one matrix of up to eight streams. h holds 64 words of the eight
// column beats, qh gets 8 x 8 words, rrec gets the packed sit_rrec_t of
// eight streams (1,496 bits, 47 words). sigma2 and sigma hold eight values.
void sit_model_qrd_wide(const svBitVecVal* h, int n_streams, int n_antennas,
                        int mmse_en, const svBitVecVal* sigma2,
                        const svBitVecVal* sigma, svBitVecVal* qh,
                        svBitVecVal* rrec);

#ifdef __cplusplus
}
#endif

#endif
