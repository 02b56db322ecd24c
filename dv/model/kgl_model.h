/* Kinglet-DAQ transaction-level reference model */
#ifndef KGL_MODEL_H
#define KGL_MODEL_H

#include <stddef.h>
#include <stdint.h>

#define KGL_MODEL_MAX_BLOCKS 32
#define KGL_MODEL_RING_BLOCKS (2 * KGL_MODEL_MAX_BLOCKS)
#define KGL_MODEL_CHANNELS 4
#define KGL_MODEL_COUNT_MASK ((UINT64_C(1) << 48) - 1)
#define KGL_MODEL_TIME_MASK ((UINT64_C(1) << 54) - 1)
#define KGL_MODEL_MERGE_BOUND 256
#define KGL_MODEL_DRAIN_INSTANTS 32
#define KGL_MODEL_SNAPSHOT_RING 128
#define KGL_MODEL_DELAY_LINE 256
#define KGL_MODEL_MAX_WORDS 32
#define KGL_MODEL_MAX_BEATS (2 + 2 * KGL_MODEL_MAX_BLOCKS)
#define KGL_MODEL_COUNTERS 16

/* Hit and single flags, as in the 4-bit packet fields */
#define KGL_MODEL_FLAG_PILEUP 0x1u
#define KGL_MODEL_FLAG_OVERRANGE 0x2u
#define KGL_MODEL_FLAG_STUCK 0x4u

/* Per-block counters, in register order from 0x80 */
enum kgl_model_counter {
    KGL_COUNT_ACCEPTED,
    KGL_COUNT_PILEUP,
    KGL_COUNT_DRAIN_LOSS,
    KGL_COUNT_ADMISSION_DROP,
    KGL_COUNT_BUFFER_FULL_DROP,
    KGL_COUNT_LATE_DROP,
    KGL_COUNT_INVALID_ENERGY,
    KGL_COUNT_DISABLED_CRYSTAL,
    KGL_COUNT_NO_TIME,
    KGL_COUNT_DEAD_TIME,
    KGL_COUNT_TAG_ERRORS,
    KGL_COUNT_OVERRANGE,
    KGL_COUNT_STUCK_EVENTS,
    KGL_COUNT_SINGLES_LIST_DROP,
    KGL_COUNT_SNAPSHOT_DROP,
    KGL_COUNT_LOSS
};

/* Global counters, in register order from 0x100 */
enum kgl_model_global_counter {
    KGL_GLOBAL_PROMPTS,
    KGL_GLOBAL_DELAYED,
    KGL_GLOBAL_KILLED_MULTIPLES,
    KGL_GLOBAL_WINDOW_OVERFLOWS,
    KGL_GLOBAL_DELAY_LINE_DROPS,
    KGL_GLOBAL_SYNCS_IGNORED,
    KGL_GLOBAL_COUNTERS
};

/* Cascade counters, in register order from 0x210 */
enum kgl_model_casc_counter {
    KGL_CASC_TX_SINGLES,
    KGL_CASC_TX_DROP,
    KGL_CASC_RX_SINGLES,
    KGL_CASC_RX_LATE,
    KGL_CASC_RX_LOST,
    KGL_CASC_RX_ERROR,
    KGL_CASC_PAIR_LOST,
    KGL_CASC_COUNTERS
};

enum kgl_model_class {
    KGL_CLASS_PROMPT,
    KGL_CLASS_DELAYED,
    KGL_CLASS_SINGLES,
    KGL_CLASS_SNAPSHOT,
    KGL_CLASS_FRAME,
    KGL_CLASSES
};

enum kgl_model_packet_type {
    KGL_PACKET_SINGLE,
    KGL_PACKET_PROMPT,
    KGL_PACKET_DELAYED,
    KGL_PACKET_SNAPSHOT,
    KGL_PACKET_FRAME_MARK
};

enum kgl_model_table {
    KGL_TABLE_WALK_ID,
    KGL_TABLE_POSITION_ID,
    KGL_TABLE_CALIBRATION_ID
};

enum kgl_model_policy {
    KGL_MODEL_ALL_PAIRS,
    KGL_MODEL_KILL_ALL,
    KGL_MODEL_HIGHEST
};

/* Block states as BLK_STATUS shows them */
enum kgl_model_state {
    KGL_MODEL_DISABLED,
    KGL_MODEL_IDLE,
    KGL_MODEL_BUSY,
    KGL_MODEL_DRAIN,
    KGL_MODEL_SETTLE,
    KGL_MODEL_UNLOCKED
};

/* Anomalies the model predicts but does not act on */
enum kgl_model_warning {
    KGL_WARN_LATE,
    KGL_WARN_ORDER,
    KGL_WARN_RESERVATION,
    KGL_WARN_WINDOW_OVERFLOW,
    KGL_WARN_DELAY_LINE,
    KGL_WARN_SNAPSHOT_RING,
    KGL_WARN_POLICY,
    KGL_WARN_SYNC,
    KGL_WARNINGS
};

/* Configuration, as raw register fields */
struct kgl_model_channel_config {
    uint32_t pedestal;
    uint32_t gain;
    uint32_t inv_tau1;
    uint32_t inv_tau2;
    uint32_t threshold;
};

struct kgl_model_block_config {
    int enable;
    int double_mwd;
    int reject;
    int snapshot;
    int singles;
    int bypass;
    int m1;
    int m2;
    int trap_length;
    int gap;
    int cft_delay;
    int cft_fraction;
    int walk_shift;
    int holdoff;
    int baseline_log;
    uint32_t arrival_threshold;
    int stuck_limit;
    int token_rate;
    int token_depth;
    int reserved;
    int cap;
    int snap_pre;
    int snap_post;
    int snap_prescale;
    int singles_weight;
    int snapshot_weight;
    struct kgl_model_channel_config channel[KGL_MODEL_CHANNELS];
};

struct kgl_model_global_config {
    int run;
    int singles;
    int snapshot;
    uint64_t sync_value;
    uint32_t frame_period;
    int window;
    int delay;
    int policy;
    int prompt_enable;
    int delayed_enable;
    uint32_t energy_low;
    uint32_t energy_high;
    int energy_shift;
    int high_water;
    uint32_t quantum[4];
    uint32_t pair_map[KGL_MODEL_MAX_BLOCKS];
    uint32_t coarse_offset[KGL_MODEL_MAX_BLOCKS];
    int casc_enable;
    int casc_position;
    int casc_slack;
    uint64_t casc_pair_map[KGL_MODEL_RING_BLOCKS];
};

/* Records */
struct kgl_model_hit {
    uint64_t time;
    uint64_t arrival_count;
    uint64_t arrival_instant;
    int32_t energy[KGL_MODEL_CHANNELS];
    int timing_channel;
    unsigned qualified;
    unsigned flags;
};

struct kgl_model_single {
    uint64_t time;
    int block;
    int crystal;
    int x;
    int y;
    unsigned energy;
    unsigned flags;
};

struct kgl_model_coinc {
    int delayed;
    struct kgl_model_single a;
    struct kgl_model_single b;
    int time_difference;
};

/* Number of a frame boundary and the count that its step loads */
struct kgl_model_frame {
    uint32_t number;
    uint64_t count;
};

struct kgl_model_packet {
    int type;
    int block;
    int length;
    uint64_t beat[KGL_MODEL_MAX_BEATS];
};

/* Input of one lane in one cycle */
struct kgl_model_lane_input {
    int valid;
    int tag;
    int sample;
};

/* Model state, shared by the model's own files */
struct kgl_fifo {
    unsigned char *data;
    size_t element;
    size_t head;
    size_t count;
    size_t capacity;
};

#define KGL_HISTORY 64
#define KGL_RAW_RING 512
#define KGL_MAX_SNAPSHOTS 4
#define KGL_STATE_HISTORY 8
#define KGL_MAX_CANDIDATES (2 * KGL_MODEL_MAX_BLOCKS)

enum kgl_mode {
    KGL_MODE_IDLE,
    KGL_MODE_BUSY,
    KGL_MODE_DRAIN,
    KGL_MODE_FILL,
    KGL_MODE_BASELINE
};

struct kgl_channel_state {
    int32_t x[KGL_HISTORY];
    int32_t y1[KGL_HISTORY];
    int32_t y[KGL_HISTORY];
    int64_t trapezoid;
    int64_t cft;
    int64_t cft_previous;
    int above;
    int last_raw;
    int run;
    int stuck;
    int64_t base;
    int64_t accumulator;
    int64_t window_value;
};

struct kgl_open_hit {
    uint64_t arrival;
    uint64_t arrival_count;
    int pileup;
    int overrange;
    int stuck;
    int picked;
    int64_t energy[KGL_MODEL_CHANNELS];
    unsigned qualified;
    unsigned crossed;
    unsigned stuck_at_arrival;
    int fraction[KGL_MODEL_CHANNELS];
    uint64_t crossing_count[KGL_MODEL_CHANNELS];
};

struct kgl_snapshot_job {
    uint64_t first;
    uint64_t last;
    uint64_t arrival_count;
    int pre;
};

struct kgl_block {
    struct kgl_model_block_config shadow;
    struct kgl_model_block_config active;
    int m;
    int holdoff_effective;
    int fill;

    /* lane input */
    int locked;
    int expected_tag;
    int partial[KGL_MODEL_CHANNELS];
    uint64_t partial_count;

    /* channel chain */
    uint64_t instant;
    struct kgl_channel_state channel[KGL_MODEL_CHANNELS];
    int64_t step_previous;
    int64_t edge_previous;
    int has_arrival;
    uint64_t last_arrival;
    uint16_t raw[KGL_RAW_RING][KGL_MODEL_CHANNELS];

    /* hit state machine */
    int mode;
    struct kgl_open_hit hit;
    int pending;
    int commit_taken;
    int boundary;
    int phase_seen;
    int start_armed;
    int start_again;
    int start_delay;
    int state_history[KGL_STATE_HISTORY];
    int drain_after_hit;
    int drain_count;
    int drain_hold;
    int drain_left;
    int clear_left;
    int drain_timed;
    int drain_steps;
    int drain_run_steps;
    int drain_dead;
    int drain_clock;
    int apply_early;
    int apply_again;
    int staged;
    struct kgl_model_block_config staged_config;

    /* baseline windows */
    int window_position;
    uint64_t window_index;
    int window_quiet;
    int previous_quiet;
    int base_count;
    int baseline_valid;

    /* snapshots */
    int prescale_count;
    int snapshot_jobs;
    struct kgl_snapshot_job snapshot_job[KGL_MAX_SNAPSHOTS];

    /* admission and buffer */
    uint64_t token_level;
    uint64_t token_last;
    int token_started;
    struct kgl_fifo buffer;
    int pool_entries;
    int uncertain_split;
    uint64_t last_single_time;
    int has_single;

    /* tables */
    int8_t walk[32];
    uint8_t position[4096];
    uint32_t calibration[256];

    uint32_t counter[KGL_MODEL_COUNTERS];
    struct kgl_fifo hits;
    struct kgl_fifo built;
    struct kgl_fifo singles_list;
    struct kgl_fifo snapshots;
};

struct kgl_coinc_item {
    struct kgl_model_single single;
    uint64_t time;
    uint64_t sequence;
    int copy;
    int excluded;
    int partners;
    int has_best;
    uint64_t best_sequence;
    unsigned best_energy;
    int candidates;
    uint64_t candidate[KGL_MAX_CANDIDATES];
};

struct kgl_coinc_window {
    int delayed;
    struct kgl_fifo items;
    uint64_t first_sequence;
    uint64_t next_sequence;
    uint64_t decide_sequence;
    int alive[KGL_MODEL_RING_BLOCKS][2];
    uint64_t alive_time[KGL_MODEL_RING_BLOCKS][2];
    struct kgl_fifo records;
};

struct kgl_checker;

struct kgl_model {
    int num_blocks;
    int sample_width;
    int merge_depth;
    int reservation_margin;
    int keep_hits;
    int merge_held;

    uint64_t count;
    int phase;
    int sync_load;
    uint32_t frame_instants;
    uint32_t frame_number;
    int frames_started;
    struct kgl_fifo frames;

    struct kgl_model_global_config global;
    struct kgl_model_lane_input lane[KGL_MODEL_MAX_BLOCKS];
    struct kgl_block block[KGL_MODEL_MAX_BLOCKS];

    /* back end; the pool follows the reservations of two cycles before */
    int pool_reserved[2];
    uint64_t progress;
    struct kgl_fifo delayed_originals;
    struct kgl_fifo delay_line;
    uint64_t delay_line_left;
    int delay_line_left_valid;
    uint32_t delay_line_edge[3][2];
    struct kgl_coinc_window prompt;
    struct kgl_coinc_window delayed;
    uint32_t global_counter[KGL_GLOBAL_COUNTERS];
    uint32_t warning[KGL_WARNINGS];

    /* cascade: the chip joined on the board and released singles not yet in the ring stream */
    struct kgl_model *peer;
    struct kgl_fifo ring_released;
    uint32_t casc_counter[KGL_CASC_COUNTERS];

    struct kgl_checker *checker;
};

/* Life cycle */
struct kgl_model *kgl_model_new(int num_blocks, int sample_width, int merge_depth);
void kgl_model_free(struct kgl_model *model);
void kgl_model_reset(struct kgl_model *model);
void kgl_model_block_reset_config(const struct kgl_model *model,
                                  struct kgl_model_block_config *config);
void kgl_model_global_reset_config(struct kgl_model_global_config *config);

/* Configuration. Shadow fields are written directly and become active at the
 * block's apply. Global fields take effect at once. */
struct kgl_model_block_config *kgl_model_shadow(struct kgl_model *model, int block);
struct kgl_model_global_config *kgl_model_global(struct kgl_model *model);
void kgl_model_commit(struct kgl_model *model, uint32_t mask);
void kgl_model_apply_now(struct kgl_model *model, int block);
void kgl_model_table_write(struct kgl_model *model, int table, int block, int index,
                           uint32_t value);
uint32_t kgl_model_table_read(const struct kgl_model *model, int table, int block, int index);
void kgl_model_set_run(struct kgl_model *model, int run);
void kgl_model_keep_hits(struct kgl_model *model, int keep);
void kgl_model_set_margin(struct kgl_model *model, int entries);
void kgl_model_hold_merge(struct kgl_model *model, int hold);

/* Cycles */
void kgl_model_lane(struct kgl_model *model, int block, int valid, int tag, int sample);
void kgl_model_cycle(struct kgl_model *model, int sync);
void kgl_model_run(struct kgl_model *model, const struct kgl_model_lane_input *lanes,
                   size_t cycles);
void kgl_model_finish(struct kgl_model *model);

/* State */
uint64_t kgl_model_count(const struct kgl_model *model);
int kgl_model_phase(const struct kgl_model *model);
int kgl_model_idle(const struct kgl_model *model);
int kgl_model_state(const struct kgl_model *model, int block);
uint32_t kgl_model_pending(const struct kgl_model *model);
uint32_t kgl_model_counter(const struct kgl_model *model, int block, int counter);
uint32_t kgl_model_global_counter(const struct kgl_model *model, int counter);
uint32_t kgl_model_casc_counter(const struct kgl_model *model, int counter);
uint32_t kgl_model_warnings(const struct kgl_model *model, int warning);
uint32_t kgl_model_delay_line_edge(const struct kgl_model *model, int offset, int dropped);
int kgl_model_block_exact(const struct kgl_model *model, int block);
int kgl_model_heff(const struct kgl_model *model, int block);

/* Expected hits of one lane, oldest first */
size_t kgl_model_hit_count(const struct kgl_model *model, int block);
const struct kgl_model_hit *kgl_model_hit_peek(const struct kgl_model *model, int block);
void kgl_model_hit_pop(struct kgl_model *model, int block);

/* Singles of one block as they leave the block builder, kept with the hits */
size_t kgl_model_built_count(const struct kgl_model *model, int block);
const struct kgl_model_single *kgl_model_built_peek(const struct kgl_model *model, int block);
void kgl_model_built_pop(struct kgl_model *model, int block);

/* Expected packets, per class and for singles and snapshots per block */
size_t kgl_model_expect_count(const struct kgl_model *model, int class_id, int block);
int kgl_model_expect_peek(const struct kgl_model *model, int class_id, int block,
                          struct kgl_model_packet *packet);
void kgl_model_expect_pop(struct kgl_model *model, int class_id, int block);
const struct kgl_model_coinc *kgl_model_coinc_peek(const struct kgl_model *model, int delayed);
const struct kgl_model_single *kgl_model_single_peek(const struct kgl_model *model, int block);

/* Test entry to the back end: a single as it leaves the block builder */
void kgl_model_inject_single(struct kgl_model *model, const struct kgl_model_single *single);

/* Cascade. Two joined models form one ring while both have CASC_CTRL.ENABLE set,
 * and the records of each then carry global blocks. */
int kgl_model_ring_join(struct kgl_model *first, struct kgl_model *second);
void kgl_model_ring_leave(struct kgl_model *model);
int kgl_model_ring_linked(const struct kgl_model *model);
int kgl_model_ring_owned(const struct kgl_model *model, int global_block);
int kgl_model_peer_idle(const struct kgl_model *model);
uint32_t kgl_model_casc_status(const struct kgl_model *model);
uint16_t kgl_model_casc_digest(const struct kgl_model *model);
uint16_t kgl_model_casc_crc_word(uint16_t crc, uint32_t word);
uint16_t kgl_model_casc_check_code(uint64_t header, uint64_t last);

/* Channel chain and block builder arithmetic */
int32_t kgl_model_sat(int64_t value, int width);
int64_t kgl_model_floor_shift(int64_t value, int shift);
int kgl_model_cft_fraction(int64_t current, int64_t previous);
uint32_t kgl_model_seed(int index);
uint32_t kgl_model_reciprocal(int64_t sum, int *leading);
int kgl_model_position(int64_t numerator, int64_t sum);
int kgl_model_build(struct kgl_model *model, int block, const struct kgl_model_hit *hit,
                    struct kgl_model_single *single);

/* Packets */
void kgl_model_encode_single(const struct kgl_model_single *single,
                             struct kgl_model_packet *packet);
void kgl_model_encode_coinc(const struct kgl_model_coinc *coinc, struct kgl_model_packet *packet);
int kgl_model_decode_single(const struct kgl_model_packet *packet,
                            struct kgl_model_single *single);
int kgl_model_decode_coinc(const struct kgl_model_packet *packet, struct kgl_model_coinc *coinc);
int kgl_model_check_snapshot(const struct kgl_model_packet *packet, int num_blocks,
                             int sample_width);
int kgl_model_check_frame_mark(const struct kgl_model_packet *packet, int num_blocks);
int kgl_model_packet_class(int type);

/* Egress rules inside the singles-list and snapshot classes, for weights as
 * written (0 counts as 1). Blocks are named by the bits of a mask. */
int kgl_model_effective_weight(int weight);
int kgl_model_list_cycle(const int *weight, int num_blocks, uint32_t waiting, int *order,
                         int capacity);
int64_t kgl_model_list_pair_bound(const int *weight, int num_blocks, uint32_t waiting, int a,
                                  int b);
int kgl_model_snapshot_round_beats(int weight);
int64_t kgl_model_snapshot_pair_bound(int weight_a, int weight_b);

/* Checker of the output stream: beats in, mismatches counted per class */
int kgl_model_observe_beat(struct kgl_model *model, uint64_t data, int last);
int kgl_model_check_errors(const struct kgl_model *model);
const char *kgl_model_check_message(const struct kgl_model *model);
void kgl_model_check_note(struct kgl_model *model, const char *text);
int kgl_model_check_finish(struct kgl_model *model);
uint32_t kgl_model_check_skipped(const struct kgl_model *model, int class_id, int block);
uint32_t kgl_model_check_matched(const struct kgl_model *model, int class_id, int block);

/* DPI-C entry points. Arguments are SystemVerilog int and longint, and every call
 * names a model by the handle that kgl_dpi_new returned. Classes follow
 * enum kgl_model_class, counters are named by their register offsets. A lane
 * that is not driven before kgl_dpi_cycle reads as not valid in that cycle. */
int kgl_dpi_new(int num_blocks, int sample_width, int merge_depth);
void kgl_dpi_free(int id);
void kgl_dpi_reset(int id);
int kgl_dpi_apb_write(int id, int address, int data, int strobe);
int kgl_dpi_apb_read(int id, int address, int *data);
void kgl_dpi_config_write(int id, int address, int data);
void kgl_dpi_apply(int id, int block);
void kgl_dpi_table_write(int id, int table, int block, int index, int value);
void kgl_dpi_keep_hits(int id, int keep);
void kgl_dpi_set_margin(int id, int entries);
void kgl_dpi_hold_merge(int id, int hold);
void kgl_dpi_lane(int id, int block, int valid, int tag, int sample);
void kgl_dpi_cycle(int id, int sync);
void kgl_dpi_finish(int id);
long long kgl_dpi_count(int id);
int kgl_dpi_phase(int id);
int kgl_dpi_idle(int id);
int kgl_dpi_state(int id, int block);
int kgl_dpi_heff(int id, int block);
int kgl_dpi_commit_taken(int id, int block);
int kgl_dpi_counter(int id, int block, int offset);
int kgl_dpi_global_counter(int id, int address);
/* 0 when the two models now form one ring */
int kgl_dpi_ring_join(int id0, int id1);
/* 0 when the model was joined and now stands alone */
int kgl_dpi_ring_leave(int id);
/* 1 while the chip shares one ring stream with its peer */
int kgl_dpi_ring_linked(int id);
/* 1 when the chip owns the ring block */
int kgl_dpi_ring_owned(int id, int global_block);
/* Expected cascade counter, named by its offset from 0x210 to 0x228 */
int kgl_dpi_casc_counter(int id, int address);
/* Expected CASC_STATUS of a quiet chip */
int kgl_dpi_casc_status(int id);
/* Settings digest that the chip's progress packets carry */
int kgl_dpi_casc_digest(int id);
/* Check code of a two-beat cascade packet from its header and last beat */
int kgl_dpi_casc_check_code(long long header, long long last);
int kgl_dpi_block_exact(int id, int block);
int kgl_dpi_warnings(int id, int kind);
int kgl_dpi_delay_line_edge(int id, int offset, int dropped);
int kgl_dpi_hit_count(int id, int block);
long long kgl_dpi_hit_time(int id, int block);
long long kgl_dpi_hit_arrival(int id, int block);
long long kgl_dpi_hit_instant(int id, int block);
int kgl_dpi_hit_energy(int id, int block, int channel);
int kgl_dpi_hit_timing_channel(int id, int block);
int kgl_dpi_hit_qualified(int id, int block);
int kgl_dpi_hit_flags(int id, int block);
void kgl_dpi_hit_pop(int id, int block);
int kgl_dpi_current(void);
int kgl_dpi_built_count(int id, int block);
long long kgl_dpi_built_time(int id, int block);
int kgl_dpi_built_field(int id, int block, int field);
void kgl_dpi_built_pop(int id, int block);
void kgl_dpi_check_note(int id, const char *text);
int kgl_dpi_expect_count(int id, int class_id, int block);
int kgl_dpi_expect_length(int id, int class_id, int block);
long long kgl_dpi_expect_beat(int id, int class_id, int block, int beat);
void kgl_dpi_expect_pop(int id, int class_id, int block);
int kgl_dpi_observe(int id, long long data, int last);
int kgl_dpi_check_errors(int id);
const char *kgl_dpi_check_message(int id);
int kgl_dpi_check_finish(int id);
int kgl_dpi_check_skipped(int id, int class_id, int block);
int kgl_dpi_list_cycle_length(int id, int waiting);
int kgl_dpi_list_cycle_block(int id, int waiting, int index);
long long kgl_dpi_list_pair_bound(int id, int waiting, int a, int b);
int kgl_dpi_snapshot_round_beats(int id, int block);
long long kgl_dpi_snapshot_pair_bound(int id, int a, int b);

/* Internal, shared between the model's files */
void kgl_fifo_init(struct kgl_fifo *fifo, size_t element);
void kgl_fifo_free(struct kgl_fifo *fifo);
void kgl_fifo_clear(struct kgl_fifo *fifo);
void *kgl_fifo_push(struct kgl_fifo *fifo);
void *kgl_fifo_at(const struct kgl_fifo *fifo, size_t index);
void kgl_fifo_pop(struct kgl_fifo *fifo);
int64_t kgl_time_difference(uint64_t a, uint64_t b);
int64_t kgl_count_difference(uint64_t a, uint64_t b);
void kgl_lane_clear(struct kgl_model *model, int block);
void kgl_lane_cycle(struct kgl_model *model, int block);
void kgl_lane_tick(struct kgl_model *model, int block);
void kgl_lane_apply(struct kgl_model *model, int block);
void kgl_back_single(struct kgl_model *model, const struct kgl_model_single *single);
void kgl_back_release_all(struct kgl_model *model);
void kgl_coinc_take(struct kgl_model *model, const struct kgl_model_single *single);
void kgl_coinc_advance(struct kgl_model *model, uint64_t progress, int all);
void kgl_ring_advance(struct kgl_model *model, int all);
void kgl_back_instant(struct kgl_model *model);
void kgl_back_flush(struct kgl_model *model);
void kgl_back_clear_block(struct kgl_model *model, int block);
int kgl_back_empty(const struct kgl_model *model);
void kgl_back_init(struct kgl_model *model);
void kgl_back_free(struct kgl_model *model);
void kgl_back_reset(struct kgl_model *model);
void kgl_checker_free(struct kgl_model *model);
void kgl_checker_reset(struct kgl_model *model);

#endif
