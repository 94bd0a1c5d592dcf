/* =============================================================================
 * cbr_flash_model.c : cell thresholds and pulse physics of the macro model
 * =============================================================================
 */

#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

/* Some simulators build this file as C++. */
#ifdef __cplusplus
extern "C" {
#endif

/* ---------------------------------------------------------------------------
 * Array and distributions
 * ---------------------------------------------------------------------------
 */
#define CELLS        137
#define LINES        512
#define NUM_BANKS    2
#define PSECT_LAST   265
#define WORDS        5

typedef struct {
  double erased_mean;
  double erased_sigma;
  double prog_mean;
  double prog_sigma;
  double tail_fraction;
  double tail_sigma;
  double prog_step_mean;
  double prog_step_sigma;
  double erase_step_mean;
  double erase_step_sigma;
  double erased_cap;
  double prog_floor;
} cell_config_t;

static cell_config_t config = {
    88.0,  /* erased mean */
    6.0,   /* erased sigma */
    168.0, /* programmed mean */
    6.0,   /* programmed sigma */
    0.001, /* tail fraction */
    12.0,  /* tail sigma */
    24.0,  /* program shift per full pulse */
    4.0,
    40.0,  /* erase shift per full pulse */
    8.0,
    111.5, /* erase-verify level less half a step */
    144.5, /* program-verify level plus half a step */
};

/* Temperature term: every threshold moves by a coefficient times the
 * distance of the sensor code from the reference code. A cell counts as
 * programmed when its stored threshold lies at or above the split level. */
typedef struct {
  double reference_code;
  double prog_coefficient;
  double erased_coefficient;
  double split;
  int code;
} temperature_t;

static temperature_t temperature = {100.0, 0.0, 0.0, 128.0, 100};

static uint64_t model_seed = 1;
static uint64_t noise_state = 0x9e3779b97f4a7c15ULL;

/* ---------------------------------------------------------------------------
 * Hashing
 * ---------------------------------------------------------------------------
 */
static uint64_t mix64(uint64_t x) {
  x += 0x9e3779b97f4a7c15ULL;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ULL;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebULL;
  return x ^ (x >> 31);
}

/* Purpose tags keep the draws of one cell independent. */
enum { DRAW_ERASED = 1, DRAW_PROG = 2, DRAW_TAIL = 3, DRAW_PROG_STEP = 4, DRAW_ERASE_STEP = 5 };

static uint64_t cell_hash(int bank, int psect, int line, int bit, int purpose, int lane) {
  uint64_t key = ((uint64_t)bank << 60) ^ ((uint64_t)psect << 44) ^ ((uint64_t)line << 28) ^
                 ((uint64_t)bit << 16) ^ ((uint64_t)purpose << 8) ^ (uint64_t)lane;
  return mix64(mix64(key) ^ model_seed);
}

static double unit_open(uint64_t h) {
  /* in (0, 1), never 0 so the logarithm stays finite */
  return ((double)(h >> 11) + 0.5) / 9007199254740992.0;
}

static double cell_gauss(int bank, int psect, int line, int bit, int purpose) {
  double u1 = unit_open(cell_hash(bank, psect, line, bit, purpose, 0));
  double u2 = unit_open(cell_hash(bank, psect, line, bit, purpose, 1));
  return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

/* The body of each state passed its verify when the cell was last written,
 * so it is cut at the verify level. Tail cells stand for cells that drifted
 * after that and are not cut. */
static double fresh_threshold(int bank, int psect, int line, int bit, int programmed) {
  double z = cell_gauss(bank, psect, line, bit, programmed ? DRAW_PROG : DRAW_ERASED);
  double tail = unit_open(cell_hash(bank, psect, line, bit, DRAW_TAIL, programmed));
  double mean = programmed ? config.prog_mean : config.erased_mean;
  double value;
  if (tail < config.tail_fraction) return mean + config.tail_sigma * z;
  value = mean + (programmed ? config.prog_sigma : config.erased_sigma) * z;
  if (programmed && value < config.prog_floor) value = config.prog_floor;
  if (!programmed && value > config.erased_cap) value = config.erased_cap;
  return value;
}

static double step_amount(int bank, int psect, int line, int bit, int purpose) {
  double mean = purpose == DRAW_PROG_STEP ? config.prog_step_mean : config.erase_step_mean;
  double sigma = purpose == DRAW_PROG_STEP ? config.prog_step_sigma : config.erase_step_sigma;
  double step = mean + sigma * cell_gauss(bank, psect, line, bit, purpose);
  return step < 0.1 * mean ? 0.1 * mean : step;
}

/* ---------------------------------------------------------------------------
 * Sparse line store
 * ---------------------------------------------------------------------------
 * Only lines touched by a preload, a pulse or a forced threshold are kept.
 * Every other line reads as freshly erased from the hash.
 */
typedef struct {
  uint32_t key;
  int used;
  double threshold[CELLS];
  uint8_t stuck[CELLS];
} line_entry_t;

static line_entry_t *table = NULL;
static size_t table_size = 0;
static size_t table_used = 0;

static uint32_t line_key(int bank, int psect, int line) {
  return ((uint32_t)bank << 20) | ((uint32_t)psect << 10) | (uint32_t)line;
}

static size_t slot_of(uint32_t key, size_t size) {
  return (size_t)(mix64(key) & (size - 1));
}

static void table_grow(void) {
  size_t new_size = table_size ? table_size * 2 : 4096;
  line_entry_t *new_table = (line_entry_t *)calloc(new_size, sizeof(line_entry_t));
  for (size_t i = 0; i < table_size; i++) {
    if (!table[i].used) continue;
    size_t slot = slot_of(table[i].key, new_size);
    while (new_table[slot].used) slot = (slot + 1) & (new_size - 1);
    new_table[slot] = table[i];
  }
  free(table);
  table = new_table;
  table_size = new_size;
}

static line_entry_t *line_find(int bank, int psect, int line) {
  if (!table_size) return NULL;
  uint32_t key = line_key(bank, psect, line);
  size_t slot = slot_of(key, table_size);
  while (table[slot].used) {
    if (table[slot].key == key) return &table[slot];
    slot = (slot + 1) & (table_size - 1);
  }
  return NULL;
}

static line_entry_t *line_get(int bank, int psect, int line) {
  line_entry_t *entry = line_find(bank, psect, line);
  if (entry) return entry;
  if (2 * (table_used + 1) > table_size) table_grow();
  uint32_t key = line_key(bank, psect, line);
  size_t slot = slot_of(key, table_size);
  while (table[slot].used) slot = (slot + 1) & (table_size - 1);
  entry = &table[slot];
  entry->used = 1;
  entry->key = key;
  for (int bit = 0; bit < CELLS; bit++) {
    entry->threshold[bit] = fresh_threshold(bank, psect, line, bit, 0);
    entry->stuck[bit] = 0;
  }
  table_used++;
  return entry;
}

static int valid_cell(int bank, int psect, int line, int bit) {
  return bank >= 0 && bank < NUM_BANKS && psect >= 0 && psect <= PSECT_LAST && line >= 0 &&
         line < LINES && bit >= 0 && bit < CELLS;
}

static double cell_threshold(int bank, int psect, int line, int bit) {
  line_entry_t *entry = line_find(bank, psect, line);
  if (entry) return entry->threshold[bit];
  return fresh_threshold(bank, psect, line, bit, 0);
}

static double temperature_term(double threshold) {
  double coefficient =
      threshold >= temperature.split ? temperature.prog_coefficient : temperature.erased_coefficient;
  return coefficient * ((double)temperature.code - temperature.reference_code);
}

/* Threshold as a read sees it, with the temperature term. */
static double read_threshold(int bank, int psect, int line, int bit) {
  double threshold = cell_threshold(bank, psect, line, bit);
  return threshold + temperature_term(threshold);
}

static int vec_bit(const svBitVecVal *vec, int bit) { return (vec[bit / 32] >> (bit % 32)) & 1; }

/* ---------------------------------------------------------------------------
 * Read noise
 * ---------------------------------------------------------------------------
 */
static uint64_t noise_next(void) {
  noise_state ^= noise_state << 13;
  noise_state ^= noise_state >> 7;
  noise_state ^= noise_state << 17;
  return noise_state;
}

static double noise_gauss(void) {
  double u1 = unit_open(noise_next());
  double u2 = unit_open(noise_next());
  return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

/* ---------------------------------------------------------------------------
 * Exported to the simulator
 * ---------------------------------------------------------------------------
 */
void fm_init(int seed) {
  model_seed = mix64((uint64_t)(uint32_t)seed ^ 0x5a17c0b1ULL);
  noise_state = mix64(model_seed ^ 0x0123456789abcdefULL) | 1;
  for (size_t i = 0; i < table_size; i++) table[i].used = 0;
  table_used = 0;
}

void fm_config(double erased_mean, double erased_sigma, double prog_mean, double prog_sigma,
               double tail_fraction, double tail_sigma) {
  config.erased_mean = erased_mean;
  config.erased_sigma = erased_sigma;
  config.prog_mean = prog_mean;
  config.prog_sigma = prog_sigma;
  config.tail_fraction = tail_fraction;
  config.tail_sigma = tail_sigma;
}

void fm_config_steps(double prog_step_mean, double prog_step_sigma, double erase_step_mean,
                     double erase_step_sigma) {
  config.prog_step_mean = prog_step_mean;
  config.prog_step_sigma = prog_step_sigma;
  config.erase_step_mean = erase_step_mean;
  config.erase_step_sigma = erase_step_sigma;
}

void fm_config_verify(double erased_cap, double prog_floor) {
  config.erased_cap = erased_cap;
  config.prog_floor = prog_floor;
}

void fm_config_temperature(double reference_code, double prog_coefficient,
                           double erased_coefficient, double split) {
  temperature.reference_code = reference_code;
  temperature.prog_coefficient = prog_coefficient;
  temperature.erased_coefficient = erased_coefficient;
  temperature.split = split;
}

void fm_set_temperature(int code) { temperature.code = code; }

/* Stored threshold, without the temperature term. */
double fm_threshold(int bank, int psect, int line, int bit) {
  if (!valid_cell(bank, psect, line, bit)) return -1.0;
  return cell_threshold(bank, psect, line, bit);
}

void fm_force_threshold(int bank, int psect, int line, int bit, double value, int stuck) {
  if (!valid_cell(bank, psect, line, bit)) return;
  line_entry_t *entry = line_get(bank, psect, line);
  entry->threshold[bit] = value;
  entry->stuck[bit] = (uint8_t)(stuck != 0);
}

/* A zero in the codeword is a programmed cell. */
void fm_preload_line(int bank, int psect, int line, const svBitVecVal *codeword) {
  if (!valid_cell(bank, psect, line, 0)) return;
  line_entry_t *entry = line_get(bank, psect, line);
  for (int bit = 0; bit < CELLS; bit++) {
    entry->threshold[bit] = fresh_threshold(bank, psect, line, bit, !vec_bit(codeword, bit));
    entry->stuck[bit] = 0;
  }
}

void fm_preload_sector_erased(int bank, int psect) {
  for (int line = 0; line < LINES; line++) {
    line_entry_t *entry = line_find(bank, psect, line);
    if (!entry) continue;
    for (int bit = 0; bit < CELLS; bit++) {
      entry->threshold[bit] = fresh_threshold(bank, psect, line, bit, 0);
      entry->stuck[bit] = 0;
    }
  }
}

/* A cell reads 1 when its threshold is below the applied code. Noise is drawn
 * only for cells within six sigma of the code, where it can change the result. */
void fm_read_line(int bank, int psect, int line, int code, double sigma, svBitVecVal *data) {
  for (int word = 0; word < WORDS; word++) data[word] = 0;
  if (!valid_cell(bank, psect, line, 0)) return;
  line_entry_t *entry = line_find(bank, psect, line);
  for (int bit = 0; bit < CELLS; bit++) {
    double threshold =
        entry ? entry->threshold[bit] : fresh_threshold(bank, psect, line, bit, 0);
    threshold += temperature_term(threshold);
    if (sigma > 0.0 && fabs(threshold - (double)code) < 6.0 * sigma) {
      threshold += sigma * noise_gauss();
    }
    if (threshold < (double)code) data[bit / 32] |= (svBitVecVal)1u << (bit % 32);
  }
}

/* Count of cells of a line that read 1 at a code, noise-free. */
int fm_ones_at(int bank, int psect, int line, int code) {
  int ones = 0;
  if (!valid_cell(bank, psect, line, 0)) return 0;
  for (int bit = 0; bit < CELLS; bit++) {
    if (read_threshold(bank, psect, line, bit) < (double)code) ones++;
  }
  return ones;
}

void fm_program(int bank, int psect, int line, const svBitVecVal *mask, double fraction) {
  if (!valid_cell(bank, psect, line, 0) || fraction <= 0.0) return;
  line_entry_t *entry = line_get(bank, psect, line);
  for (int bit = 0; bit < CELLS; bit++) {
    if (!vec_bit(mask, bit) || entry->stuck[bit]) continue;
    entry->threshold[bit] += fraction * step_amount(bank, psect, line, bit, DRAW_PROG_STEP);
  }
}

/* An erase pulse moves every cell of the sector down, but never below the
 * cell's own erased threshold, so repeated erases settle instead of drifting.
 * A weak-tail cell whose erased threshold lies above the erase-verify level
 * can still be erased to just under that level, so it costs pulses rather
 * than making every sector unerasable. */
void fm_erase(int bank, int psect, double fraction) {
  if (!valid_cell(bank, psect, 0, 0) || fraction <= 0.0) return;
  for (int line = 0; line < LINES; line++) {
    line_entry_t *entry = line_get(bank, psect, line);
    for (int bit = 0; bit < CELLS; bit++) {
      if (entry->stuck[bit]) continue;
      double floor_value = fresh_threshold(bank, psect, line, bit, 0);
      if (floor_value > config.erased_cap) floor_value = config.erased_cap;
      double value =
          entry->threshold[bit] - fraction * step_amount(bank, psect, line, bit, DRAW_ERASE_STEP);
      if (entry->threshold[bit] < floor_value) {
        floor_value = entry->threshold[bit];
      }
      entry->threshold[bit] = value < floor_value ? floor_value : value;
    }
  }
}

int fm_touched_lines(void) { return (int)table_used; }

/* Pin-timing draws share the noise generator, so a run depends only on the
 * model seed and not on the simulator's own. */
int fm_random(int range) {
  if (range <= 0) return 0;
  return (int)(noise_next() % (uint64_t)range);
}

/* ---------------------------------------------------------------------------
 * Margin scan counts
 * ---------------------------------------------------------------------------
 * The expected codewords of a sector are loaded line by line, then one call
 * counts F_P and F_E at every code from 0 to 256 from the noise-free
 * thresholds. Code 256 is the virtual end above the last real code.
 */
#define SCAN_CODES 257

static svBitVecVal scan_expected[LINES][WORDS];
static int scan_fail_program[SCAN_CODES];
static int scan_fail_erase[SCAN_CODES];

void fm_scan_expect(int line, const svBitVecVal *codeword) {
  if (line < 0 || line >= LINES) return;
  for (int word = 0; word < WORDS; word++) scan_expected[line][word] = codeword[word];
}

/* A cell reads 1 at code r exactly when its threshold is below r, so the
 * first such code is floor(threshold) + 1, clamped to 0..256. */
static int first_code_reading_one(double threshold) {
  double first = floor(threshold) + 1.0;
  if (first < 0.0) return 0;
  if (first > 256.0) return 256;
  return (int)first;
}

void fm_scan_profile(int bank, int psect) {
  int first_program[SCAN_CODES];
  int first_erase[SCAN_CODES];
  int erased_cells = 0;
  memset(first_program, 0, sizeof(first_program));
  memset(first_erase, 0, sizeof(first_erase));
  if (valid_cell(bank, psect, 0, 0)) {
    for (int line = 0; line < LINES; line++) {
      for (int bit = 0; bit < CELLS; bit++) {
        int code = first_code_reading_one(read_threshold(bank, psect, line, bit));
        if (vec_bit(scan_expected[line], bit)) {
          first_erase[code]++;
          erased_cells++;
        } else {
          first_program[code]++;
        }
      }
    }
  }
  int program_sum = 0;
  int erase_sum = 0;
  for (int code = 0; code < SCAN_CODES; code++) {
    program_sum += first_program[code];
    erase_sum += first_erase[code];
    scan_fail_program[code] = program_sum;
    scan_fail_erase[code] = erased_cells - erase_sum;
  }
}

int fm_scan_fail_program(int code) {
  return code >= 0 && code < SCAN_CODES ? scan_fail_program[code] : -1;
}

int fm_scan_fail_erase(int code) {
  return code >= 0 && code < SCAN_CODES ? scan_fail_erase[code] : -1;
}

#ifdef __cplusplus
}
#endif
