#ifndef LMJ_MODEL_H
#define LMJ_MODEL_H

/*
 * C interface of the reference model, for DPI-C and C harnesses.
 *
 * Cube order: a cube's 16,384 coefficients indexed as in the LPDDR cube
 * layout, i = base(t) + (s' * dy + y') * dx + x' for subband t in list order.
 * Leaf words are 10 bytes each, little endian, child c in bits 20c+19:20c.
 * Octree words are 40-bit values in the low bits of a uint64_t.
 * Every function returns 0 on success and a negative value on bad arguments.
 */

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define LMJ_CUBE_COEFS 16384
#define LMJ_CUBE_BYTES 40960
#define LMJ_LEAF_WORDS 4096
#define LMJ_LEAF_WORD_BYTES 10
#define LMJ_OCTREE_WORDS 582
#define LMJ_SUBBANDS 22
#define LMJ_HULL_RECORD_BYTES 1024

/* modes, as in JOB_MODE bits 1:0 */
#define LMJ_MODE_LOSSLESS 0u
#define LMJ_MODE_FIXED_RATE 1u
#define LMJ_MODE_FIXED_QUALITY 2u

typedef struct {
  uint32_t mode;
  uint32_t cap_bytes;     /* used in fixed-rate mode only */
  uint32_t quality_plane; /* used in fixed-quality mode only */
  uint32_t slot_bytes;    /* hull record plus stream capacity */
  uint32_t load_error;    /* hull record flag bit 1 */
  uint32_t saturated;     /* a coefficient was clipped; flags the stripe, not the record */
} lmj_cube_params_t;

typedef struct {
  uint32_t stream_bytes;  /* recorded length of the last recorded pass end */
  uint32_t emitted_bytes; /* bytes produced including the flush */
  uint32_t passes;
  uint32_t top_planes;
  uint32_t flags;        /* hull record flags: 1 slot overflow, 2 load error */
  uint32_t hull_points;  /* including the start point */
  uint32_t record_bytes; /* 16 + 16 * hull_points */
  uint32_t decisions;    /* beats the coder takes, pass and cube ends included */
  uint32_t finished;     /* 1 when the cube ended by the algorithm, 0 when stopped */
} lmj_cube_result_t;

/*
 * Encodes one cube. stream receives up to stream_capacity of the emitted
 * bytes, hull_record receives record_bytes bytes (at most 1,024).
 */
int lmj_encode_cube(const int32_t *coefs, const lmj_cube_params_t *params, uint8_t *stream,
                    uint32_t stream_capacity, uint8_t *hull_record, lmj_cube_result_t *result);

/* The same from the 40,960 bytes of the LPDDR cube layout. */
int lmj_encode_cube_layout(const uint8_t *layout, const lmj_cube_params_t *params, uint8_t *stream,
                           uint32_t stream_capacity, uint8_t *hull_record,
                           lmj_cube_result_t *result);

/* Cube order to and from the LPDDR layout bytes; saturated is set when clipped. */
int lmj_cube_to_layout(const int32_t *coefs, uint8_t *layout, uint32_t *saturated);
int lmj_layout_to_cube(const uint8_t *layout, int32_t *coefs);

/* Leaf words (4,096 x 10 bytes), octree words (582), root plane counts (22) and P_top. */
int lmj_cube_words(const int32_t *coefs, uint8_t *leaf, uint64_t *octree, uint8_t *roots,
                   uint32_t *top_planes);

/*
 * Decodes a prefix of a stream with the header's top plane count and pass
 * count. coefs receives the reconstruction in cube order, decisions and
 * passes_done how far the decoder got.
 */
int lmj_decode_prefix(const uint8_t *bytes, uint32_t length, uint32_t top_planes, uint32_t passes,
                      int32_t *coefs, uint32_t *decisions, uint32_t *passes_done);

/* Transform of one stripe, [32][bands][512] in, full Mallat array of the same shape out. */
int lmj_transform_stripe(const int32_t *samples, uint32_t bands, int32_t *mallat);

/* filters, as in JOB_MODE bit 4 */
#define LMJ_FILTER_53 0u
#define LMJ_FILTER_97 1u

/* The same with either filter; 9/7 is the fixed-point lifting of samples multiplied by 3. */
int lmj_transform_stripe_filter(const int32_t *samples, uint32_t bands, uint32_t filter, int32_t *mallat);

/*
 * Inverse of a whole Mallat array. 5/3 is exact; 9/7 runs in double
 * precision with the real constants, divides by 3 and rounds each sample to
 * the nearest integer.
 */
int lmj_inverse_stripe(const int32_t *mallat, uint32_t bands, uint32_t filter, int32_t *samples);

/* Cube c of a transformed stripe, in cube order. */
int lmj_extract_cube(const int32_t *mallat, uint32_t bands, uint32_t cube, int32_t *coefs,
                     uint32_t *saturated);

/* The reverse: a cube's coefficients, in cube order, written into cube c of a Mallat array. */
int lmj_insert_cube(const int32_t *coefs, uint32_t bands, uint32_t cube, int32_t *mallat);

/* Synthetic scene, [lines][bands][512] 14-bit samples. */
int lmj_scene(uint32_t seed, uint32_t bands, uint32_t lines, uint16_t *samples);

typedef struct {
  uint32_t bands;
  uint32_t mode;
  uint32_t filter;
  uint32_t quality_plane;
  uint32_t cube_cap; /* quarter shares */
  uint32_t budget;   /* fixed-rate stripe budget in bytes */
  uint32_t job_id;
  uint32_t slot_bytes;
  uint32_t engine_id;
  uint32_t priority[16]; /* CUBE_PRIORITY_0 to 15: w of cube 16k + j in bits 2j+1:2j of word k */
} lmj_job_params_t;

/*
 * Fixed-rate cap_w of a cube of priority w, in quarter shares, for w = 0 to 3,
 * over the first bands / 16 words of priority.
 */
int lmj_priority_caps(const uint32_t *priority, uint32_t bands, uint32_t cube_cap, uint32_t *caps);

/*
 * Whole job: samples [stripes][32][bands][512] in, the data ring's packets
 * back to back and the 16-byte descriptors out. Returns -2 when a buffer is
 * too small; the needed sizes are still written. A lossless 9/7 job is
 * refused with -1, as START refuses it.
 */
int lmj_run_job(const uint16_t *samples, uint32_t stripes, const lmj_job_params_t *job,
                uint8_t *ring, uint32_t ring_capacity, uint32_t *ring_bytes, uint8_t *descriptors,
                uint32_t descriptor_capacity, uint32_t *descriptor_count);

/* line faults, as sent by the sensor */
#define LMJ_FAULT_SHORT 1u         /* band-line band ends after length samples */
#define LMJ_FAULT_LONG 2u          /* band-line band has length extra samples */
#define LMJ_FAULT_MISSING_BANDS 3u /* tuser after band band-lines; length unused */
#define LMJ_FAULT_EXTRA_BANDS 4u   /* length band-lines after the line's last; band unused */
#define LMJ_FAULT_TRUNCATED 5u     /* line ends after length samples of band-line band */

typedef struct {
  uint32_t kind;
  uint32_t line; /* line in the job */
  uint32_t band;
  uint32_t length;
} lmj_line_fault_t;

/*
 * The same job with line faults. samples holds the sensor's value at every
 * position; the model fills what ingest fills and sets the header's fill and
 * overlong flags. Returns -1 for a fault outside the job or the line.
 */
int lmj_run_job_faults(const uint16_t *samples, uint32_t stripes, const lmj_job_params_t *job,
                       const lmj_line_fault_t *faults, uint32_t fault_count, uint8_t *ring,
                       uint32_t ring_capacity, uint32_t *ring_bytes, uint8_t *descriptors,
                       uint32_t descriptor_capacity, uint32_t *descriptor_count);

/* bad-pixel map: element (band, pixel) is bit pixel % 32 of word 16 band + pixel / 32 */
#define LMJ_MAP_WORDS 4096

typedef struct {
  uint32_t filled;   /* STAT_FILLED: positions filled by line faults, and bad samples without a good neighbour */
  uint32_t replaced; /* STAT_REPLACED */
} lmj_ingest_counts_t;

/*
 * What ingest stores for the same samples and faults: the fill, then, with a
 * map of LMJ_MAP_WORDS words, bad-pixel replacement. stored receives
 * [stripes][32][bands][512] samples. counts may be null.
 */
int lmj_ingest(const uint16_t *samples, uint32_t stripes, uint32_t bands, const lmj_line_fault_t *faults,
               uint32_t fault_count, const uint32_t *map, uint16_t *stored, lmj_ingest_counts_t *counts);

/*
 * lmj_run_job_faults of a job with JOB_MODE bit 24 set, replacing from map.
 * A null map gives a job without replacement. counts may be null.
 */
int lmj_run_job_map(const uint16_t *samples, uint32_t stripes, const lmj_job_params_t *job,
                    const lmj_line_fault_t *faults, uint32_t fault_count, const uint32_t *map, uint8_t *ring,
                    uint32_t ring_capacity, uint32_t *ring_bytes, uint8_t *descriptors,
                    uint32_t descriptor_capacity, uint32_t *descriptor_count, lmj_ingest_counts_t *counts);

typedef struct {
  uint32_t threshold; /* T, 0 to 768 */
  uint32_t leftover;  /* R */
  uint32_t over_budget;
  uint32_t written; /* data ring bytes of the stripe's packets */
  uint32_t clamped; /* hull segments whose shifted bin b + 16w passed 767 */
} lmj_alloc_result_t;

/*
 * Rate allocation of one fixed-rate stripe from its cubes' hull records, in
 * cube order, LMJ_HULL_RECORD_BYTES apart. payloads receives one length per
 * cube and histogram, when given, the 768 bins before the scan.
 */
int lmj_allocate_stripe(const uint8_t *hull_records, uint32_t cubes, uint32_t budget, lmj_alloc_result_t *result,
                        uint32_t *payloads, uint64_t *histogram);

/* The same with the priority w of every cube, 0 to 3; a null weights is all zero. */
int lmj_allocate_stripe_weighted(const uint8_t *hull_records, uint32_t cubes, uint32_t budget,
                                 const uint8_t *weights, lmj_alloc_result_t *result, uint32_t *payloads,
                                 uint64_t *histogram);

/* IEEE 802.3 CRC-32. */
uint32_t lmj_crc32(const uint8_t *bytes, uint32_t length);

#ifdef __cplusplus
}
#endif

#endif
