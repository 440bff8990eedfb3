/* Stub formation reference model */
#ifndef HSL_MODEL_PAIR_H
#define HSL_MODEL_PAIR_H

#include "hsl_model_cluster.h"

#ifdef __cplusplus
extern "C" {
#endif

#define HM_REGIONS 8
#define HM_REGION_CAPACITY 256
#define HM_CORRELATOR_WINDOW 32
#define HM_WINDOW_BANDS 4
#define HM_BAND_ROW_HALF 128
#define HM_BAND_ENTRIES 32
#define HM_REACH_LOW 6           /* widened reach of a band: -BEND_WINDOW - 6 to BEND_WINDOW + 12 */
#define HM_REACH_HIGH 12
#define HM_TABLE_WORDS 2048

/* Correlator settings of one crossing; dt_min and region_offset are signed */
typedef struct {
  int bend_window, row_tolerance, dt_min, dt_shift, rt_edge[5], region_offset[8], default_decision;
} hm_back_cfg_t;

/* Passed stub; word is the 32-bit stub word */
typedef struct {
  int col_half, row_half, bend, dt_bin, rt_bin, quality;
  unsigned word;
} hm_stub_t;

typedef struct {
  int clusters_discarded, store_region_full, window_dropped, table_double, stubs_passed;
  int capacity_limited;          /* a region or a window limit may have cut the result */
  int store_limited;             /* a store region of either layer holds more than 256 */
  int window_limited;            /* some band holds more tops in a bottom's reach than its entries */
  int window_band_max;           /* most stored tops of one band in one bottom's widened reach */
  int store_lanes;               /* lanes, one bit each, whose bottoms or tops a store overflow can cut */
  int discarded[2];              /* per layer, 0 bottom, 1 top */
  int region_stored[2][8];       /* clusters that pass the discard rules, per layer and region */
  int region_limited[2];         /* a region of this layer holds more than 256 */
  int window_max;                /* most stored tops within one bottom's bend window */
  int window_reach_max;          /* the same widened by six half-pixels on each side */
  int candidates;
} hm_pair_stats_t;

/* Candidate before the table lookup */
typedef struct {
  int region, bend, dt, dt_bin, rt_bin, width_class;
  int col_half, row_half;        /* of the bottom cluster */
  int bottom, top, rank;         /* indices into the inputs, rank 0 or 1 */
  unsigned address;              /* 15-bit table address */
} hm_cand_t;

/* Store discard and candidates; returns the number written to out */
int hm_candidates(const hm_cluster_t *bottom, int nb, const hm_cluster_t *top, int nt,
                  const hm_back_cfg_t *cfg, hm_cand_t *out, int max_out, hm_pair_stats_t *stats);

/* Candidates, table lookup and default decision; returns passed stubs */
int hm_correlate(const hm_cluster_t *bottom, int nb, const hm_cluster_t *top, int nt,
                 const hm_back_cfg_t *cfg, const unsigned long long table_words[2048],
                 const unsigned char table_double[2048], hm_stub_t *out, int max_out,
                 hm_pair_stats_t *stats);

/* A stored bottom and top pair gives exactly these candidate fields (bend, dt_bin,
   rt_bin, width_class, col_half, row_half, region), ranked or not */
int hm_pair_exists(const hm_cluster_t *bottom, int nb, const hm_cluster_t *top, int nt,
                   const hm_back_cfg_t *cfg, const hm_cand_t *cand);

/* A stored bottom and top pair of these clusters gives this stub word with this table */
int hm_stub_possible(const hm_cluster_t *bottom, int nb, const hm_cluster_t *top, int nt,
                     const hm_back_cfg_t *cfg, const unsigned long long table_words[2048],
                     const unsigned char table_double[2048], unsigned word);

/* Whether a cluster of the bottom (layer 0) or top (layer 1) store passes the discard rules */
int hm_cluster_stored(const hm_cluster_t *cluster, int layer, const hm_back_cfg_t *cfg);

/* Reads of the store word of cluster index of the bottom (layer 0) or top (layer 1) list in a crossing.
   A bottom is read once, by its own lane. A top must be read by each lane with a stored bottom that has
   it within the bend window, and may be read by each lane of its own or a neighbour region that stores
   a bottom at all. */
void hm_store_reads(const hm_cluster_t *bottom, int nb, const hm_cluster_t *top, int nt, int layer, int index,
                    const hm_back_cfg_t *cfg, int *sure, int *possible);

/* Candidate pairs, before ranking, in which the given bottom (layer 0) or top (layer 1) cluster takes part */
int hm_cluster_pairs(const hm_cluster_t *bottom, int nb, const hm_cluster_t *top, int nt,
                     const hm_back_cfg_t *cfg, int layer, int index);

/* 32-bit stub word from its fields */
unsigned hm_stub_word(int col_half, int row_half, int bend, int dt_bin, int rt_bin, int quality);

#ifdef __cplusplus
}
#endif

#endif
