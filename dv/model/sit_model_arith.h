// ============================================================================
// sit_model_arith.h : QRD, rotation, derivation and LLR arithmetic
// ============================================================================

#ifndef SIT_MODEL_ARITH_H
#define SIT_MODEL_ARITH_H

#include <cstdint>

#include "sit_model_search.h"

namespace sit {

// ============================================================================
// Channel result of one matrix
// ============================================================================

struct QrdResult {
  int32_t qh[kStreams][8][2] = {};
  RRecord rrec;
};

// h[i][j][part]: antenna i, stream j, Q3.12
QrdResult qrd_matrix(const int32_t h[8][kStreams][2], int n_antennas,
                     int n_streams, int mmse_en,
                     const uint32_t sigma2[kStreams],
                     const uint32_t sigma[kStreams]);

// ytilde[k][part] in Z format from Q^H rows and y[i][part] in Q3.12
void rotate(const QrdResult& channel, const int32_t y[8][2],
            int64_t ytilde[kStreams][2]);

// Packed sit_rrec_t of eight streams, 1,496 bits in 47 words
void pack_rrec_wide(const RRecord& rrec, uint32_t* words);

// ============================================================================
// Derivation
// ============================================================================

uint32_t derive_sigma(uint32_t sigma2);
uint32_t derive_mult(uint32_t scale, uint32_t sigma2);
uint64_t derive_clip(uint32_t clip, uint32_t mult);

// ============================================================================
// LLR beat
// ============================================================================

struct LlrDesc {
  int      n_streams            = 1;
  int      modulation[kStreams] = {};
  int      soft_en              = 0;
  int      early_keep           = 0;
  uint32_t llr_clip             = 0;
  uint32_t llr_mult[kStreams]   = {};
  uint32_t label_i[21]   = {};
  uint32_t label_q[21]   = {};
};

// Soft LLR magnitude from a counter-hypothesis metric
uint32_t soft_magnitude(uint64_t cbar, uint64_t lambda, uint32_t mult,
                        uint32_t clip);

// 48 bytes of LLRs for a result; zero for an erasure
void llr_beat(const LlrDesc& desc, const ResultHead& head, uint8_t llr[48]);

}  // namespace sit

#endif
