/* Testbench VPI helper: memory preload, upsets and wall clock */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>
#include <vpi_user.h>

#define MAX_TARGETS 65536
#define NAME_LEN 512
/* Widest register or memory word that an upset or a forced word can reach */
#define MAX_WIDTH 1024
#define VEC_WORDS (MAX_WIDTH / 32)

enum { KIND_TMR = 0, KIND_TMR_CFG = 1, KIND_RAM = 2, KIND_RAM_OTHER = 3, KIND_ARRAY = 4, KIND_PLAIN = 5 };
#define KIND_COUNT 6

struct target {
  vpiHandle copy[3];
  vpiHandle mem;
  int kind;
  int control;
  int width;
  int words;
  int zero_at_start;
  const char *plain;
  char name[NAME_LEN];
};

/* Units whose triplets the control kind hits: trigger, commit engine, watchdog
   and fault manager, counters with the time tag */
static const char *const control_scopes[] = {".u_trigger.", ".u_cfg.u_commit.", ".u_fault_mgr.",
                                             ".u_counters.", NULL};

static struct target *targets;
static int target_count;
static int scanned;
static unsigned long long upset_state = 1;
static int ram_used_words = 16;
static int upset_count;

/* Draw from a 64-bit linear congruential generator */
static unsigned draw(void) {
  upset_state = upset_state * 6364136223846793005ULL + 1442695040888963407ULL;
  return (unsigned)(upset_state >> 33);
}

/* Variables of one scope that the upsets and the preload use. The plain ones
   are flops and arrays outside the triplets and RAM wrappers, each a target of
   its own that only a glob ending in its name reaches. */
enum {
  VAR_COPY0 = 0,
  VAR_COPY1,
  VAR_COPY2,
  VAR_MEM,
  VAR_DATA,
  VAR_CODE,
  VAR_SLOT,
  VAR_COUNT
};
#define VAR_PLAIN_FIRST VAR_DATA
static const char *const var_names[VAR_COUNT] = {"copy0_reg", "copy1_reg", "copy2_reg", "mem",
                                                 "data_reg",  "code_reg",  "slot_reg"};
static const char *const plain_modules[VAR_COUNT] = {NULL, NULL, NULL, NULL,
                                                     "tk_neuron_bank", "tk_neuron_bank",
                                                     "tk_evt_out"};

/* Find the variables declared in this very scope. Walk its own items once,
   because a lookup by full name searches from the top of the design in some
   simulators and took minutes over the whole block in Icarus. */
static void scope_vars(vpiHandle scope, vpiHandle found[VAR_COUNT]) {
  static const PLI_INT32 relations[] = {vpiReg, vpiMemory, vpiRegArray};
  size_t r;
  int v;

  for (v = 0; v < VAR_COUNT; v++) {
    found[v] = NULL;
  }
  for (r = 0; r < sizeof relations / sizeof relations[0]; r++) {
    vpiHandle iter = vpi_iterate(relations[r], scope);
    vpiHandle item;

    if (!iter) {
      continue;
    }
    while ((item = vpi_scan(iter)) != NULL) {
      const char *name = vpi_get_str(vpiName, item);
      for (v = 0; name && v < VAR_COUNT; v++) {
        if (!found[v] && strcmp(name, var_names[v]) == 0) {
          found[v] = item;
        }
      }
    }
  }
}

static int in_control_scope(const char *scope) {
  int i;
  for (i = 0; control_scopes[i]; i++) {
    if (strstr(scope, control_scopes[i])) {
      return 1;
    }
  }
  return 0;
}

/* End the run when a table of the design walk is full. Exit at once rather
   than through vpiFinish, which some simulators end with a zero status after
   the caller has gone on with a cut table. */
static void walk_overflow(const char *table, int limit, const char *scope) {
  char name[NAME_LEN] = "tb";
  s_vpi_vlog_info info;
  int i;

  if (vpi_get_vlog_info(&info)) {
    for (i = 0; i < info.argc; i++) {
      if (info.argv[i] && strncmp(info.argv[i], "+name=", 6) == 0) {
        snprintf(name, sizeof name, "%s", info.argv[i] + 6);
      }
    }
  }
  vpi_printf("FAIL %s: upset scan: more than %d %s, the walk stopped at %s\n", name, limit,
             table, scope);
  fflush(stdout);
  exit(1);
}

/* Add the plain registers and arrays of one scope */
static void add_plain_targets(const char *scope, const char *definition, vpiHandle vars[VAR_COUNT]) {
  int v;

  for (v = VAR_PLAIN_FIRST; v < VAR_COUNT; v++) {
    struct target *t;
    vpiHandle word;

    if (!vars[v] || !definition || strcmp(definition, plain_modules[v]) != 0) {
      continue;
    }
    if (target_count >= MAX_TARGETS) {
      walk_overflow("upset targets", MAX_TARGETS, scope);
    }
    t = &targets[target_count];
    memset(t, 0, sizeof *t);
    snprintf(t->name, NAME_LEN, "%s.%s", scope, var_names[v]);
    t->kind = KIND_PLAIN;
    t->plain = var_names[v];
    if (vpi_get(vpiType, vars[v]) == vpiReg) {
      t->copy[0] = vars[v];
      t->width = vpi_get(vpiSize, vars[v]);
    } else {
      word = vpi_handle_by_index(vars[v], 0);
      if (!word) {
        continue;
      }
      t->mem = vars[v];
      t->words = vpi_get(vpiSize, vars[v]);
      t->width = vpi_get(vpiSize, word);
    }
    if (t->width > MAX_WIDTH) {
      walk_overflow("bits in one plain register", MAX_WIDTH, scope);
    }
    target_count++;
  }
}

static void add_target(vpiHandle handle, const char *scope, const char *definition,
                       const char *parent) {
  vpiHandle vars[VAR_COUNT];
  vpiHandle copy0;
  vpiHandle mem = NULL;
  int array = 0;
  struct target *t;

  scope_vars(handle, vars);
  copy0 = vars[VAR_COPY0];

  /* Only the SRAM macro models count as memories for the upset kinds. The
     flop arrays of the RAM and FIFO wrappers are reached by name patterns only. */
  if (!definition || strncmp(definition, "RM_IHPSG13_", 11) == 0) {
    mem = vars[VAR_MEM];
    array = mem && !definition && parent && strncmp(parent, "tk_", 3) == 0;
  } else if (strncmp(definition, "tk_", 3) == 0) {
    mem = vars[VAR_MEM];
    array = mem != NULL;
  }

  add_plain_targets(scope, definition, vars);
  if (!copy0 && !mem) {
    return;
  }
  if (target_count >= MAX_TARGETS) {
    walk_overflow("upset targets", MAX_TARGETS, scope);
  }
  t = &targets[target_count];
  memset(t, 0, sizeof *t);
  snprintf(t->name, NAME_LEN, "%s", scope);
  if (copy0) {
    t->copy[0] = copy0;
    t->copy[1] = vars[VAR_COPY1];
    t->copy[2] = vars[VAR_COPY2];
    if (!t->copy[1] || !t->copy[2]) {
      return;
    }
    t->width = vpi_get(vpiSize, copy0);
    if (t->width > MAX_WIDTH) {
      walk_overflow("bits in one triplet copy", MAX_WIDTH, scope);
    }
    t->kind = strstr(scope, ".u_cfg") ? KIND_TMR_CFG : KIND_TMR;
    t->control = in_control_scope(scope);
  } else {
    vpiHandle word = vpi_handle_by_index(mem, 0);
    if (!word) {
      return;
    }
    t->mem = mem;
    t->words = vpi_get(vpiSize, mem);
    t->width = vpi_get(vpiSize, word);
    if (t->width > MAX_WIDTH) {
      walk_overflow("bits in one memory word", MAX_WIDTH, scope);
    }
    t->kind = strstr(scope, "neuron") ? KIND_RAM : KIND_RAM_OTHER;
    t->zero_at_start = 1;
    if (array) {
      /* Icarus sees the flop arrays of generate blocks and always zeroed them */
      t->kind = KIND_ARRAY;
#ifdef TB_VPI_SYSTF
      t->zero_at_start = !definition;
#else
      t->zero_at_start = 0;
#endif
    }
  }
  target_count++;
}

/* Remember a scope name, and return 1 if it was seen before. One slot always
   stays empty, so that a probe for a new name ends. */
#define SEEN_SLOTS (1 << 17)
static char **seen;
static int seen_count;

static int seen_before(const char *name) {
  unsigned long hash = 5381;
  const char *c;
  unsigned slot;

  if (!seen) {
    seen = (char **)calloc(SEEN_SLOTS, sizeof *seen);
  }
  for (c = name; *c; c++) {
    hash = hash * 33u + (unsigned char)*c;
  }
  slot = (unsigned)(hash & (SEEN_SLOTS - 1));
  while (seen[slot]) {
    if (strcmp(seen[slot], name) == 0) {
      return 1;
    }
    slot = (slot + 1) & (SEEN_SLOTS - 1);
  }
  if (seen_count >= SEEN_SLOTS - 1) {
    walk_overflow("scopes", SEEN_SLOTS - 1, name);
  }
  seen[slot] = strdup(name);
  seen_count++;
  return 0;
}

static void walk(vpiHandle scope, const char *parent);

static void walk_children(vpiHandle scope, PLI_INT32 relation, const char *parent) {
  vpiHandle iter = vpi_iterate(relation, scope);
  vpiHandle sub;

  if (!iter) {
    return;
  }
  while ((sub = vpi_scan(iter)) != NULL) {
    walk(sub, parent);
  }
}

/* Walk the instance tree and keep every triplet and macro array. Simulators
   differ in which of the two relations holds generate blocks and modules, so
   follow both and visit each scope once. */
static void walk(vpiHandle scope, const char *parent) {
  const char *name = vpi_get_str(vpiFullName, scope);
  const char *definition;
  char copy[NAME_LEN];
  char kind[NAME_LEN];
  size_t length;

  /* Copy the name first, because the returned string can be a shared buffer */
  if (!name) {
    return;
  }
  snprintf(copy, sizeof copy, "%s", name);

  /* Bound checkers and the standard cells of a gate netlist hold no copies of
     their own. Skipping the cells also keeps a netlist's scopes within the table,
     which ends the run when it overflows. */
  definition = vpi_get_str(vpiDefName, scope);
  length = definition ? strlen(definition) : 0;
  if (length > 4 && strcmp(definition + length - 4, "_chk") == 0) {
    return;
  }
  if (definition && strncmp(definition, "sg13g2_", 7) == 0) {
    return;
  }
  if (definition) {
    snprintf(kind, sizeof kind, "%s", definition);
  }
  if (seen_before(copy)) {
    return;
  }
  add_target(scope, copy, definition ? kind : NULL, parent);

  /* Generate blocks pass on the definition of the module that holds them */
  if (!definition) {
    snprintf(kind, sizeof kind, "%s", parent ? parent : "");
  }
  walk_children(scope, vpiInternalScope, kind);
  walk_children(scope, vpiModule, kind);
}

static void scan_design(void) {
  vpiHandle iter;
  vpiHandle top;
  int counts[KIND_COUNT] = {0, 0, 0, 0, 0, 0};
  int control = 0;
  int list = 0;
  int i;
  s_vpi_vlog_info info;

  if (scanned) {
    return;
  }
  scanned = 1;
  targets = (struct target *)calloc(MAX_TARGETS, sizeof *targets);
  iter = vpi_iterate(vpiModule, NULL);
  if (iter) {
    while ((top = vpi_scan(iter)) != NULL) {
      walk(top, NULL);
    }
  }
  for (i = 0; i < target_count; i++) {
    counts[targets[i].kind]++;
    control += targets[i].control;
  }
  vpi_printf("upset scan: %d triplets outside configuration, %d in configuration, "
             "%d weight macros, %d other macros, %d control triplets\n",
             counts[KIND_TMR], counts[KIND_TMR_CFG], counts[KIND_RAM], counts[KIND_RAM_OTHER],
             control);
  vpi_printf("upset scan: %d flop arrays, %d plain registers and arrays\n", counts[KIND_ARRAY],
             counts[KIND_PLAIN]);

  /* List every target for +upset_list, to help write name patterns */
  if (vpi_get_vlog_info(&info)) {
    for (i = 0; i < info.argc; i++) {
      if (info.argv[i] && strcmp(info.argv[i], "+upset_list") == 0) {
        list = 1;
      }
    }
  }
  for (i = 0; list && i < target_count; i++) {
    vpi_printf("upset target %s %s %d x %d\n", targets[i].name,
               targets[i].kind == KIND_PLAIN
                   ? "plain"
                   : (targets[i].mem ? (targets[i].kind == KIND_ARRAY ? "array" : "macro")
                                     : "triplet"),
               targets[i].mem ? targets[i].words : (targets[i].plain ? 1 : 3), targets[i].width);
  }
}

static void put_word(vpiHandle h, int width, const s_vpi_vecval *vec) {
  s_vpi_value value;
  (void)width;
  value.format = vpiVectorVal;
  value.value.vector = (s_vpi_vecval *)vec;
  vpi_put_value(h, &value, NULL, vpiNoDelay);
}

/* Zero every word of every macro model */
static int mem_clear(void) {
  s_vpi_vecval zero[VEC_WORDS];
  int i;
  int w;
  int macros = 0;

  scan_design();
  memset(zero, 0, sizeof zero);
  for (i = 0; i < target_count; i++) {
    if (!targets[i].mem || !targets[i].zero_at_start || targets[i].plain) {
      continue;
    }
    for (w = 0; w < targets[i].words; w++) {
      vpiHandle word = vpi_handle_by_index(targets[i].mem, w);
      if (word) {
        put_word(word, targets[i].width, zero);
      }
    }
    macros += targets[i].kind != KIND_ARRAY;
  }
  return macros;
}

static int kind_matches(int want, const struct target *t) {
  int kind = t->kind;
  switch (want) {
    case 0:
      return kind == KIND_TMR || kind == KIND_TMR_CFG;
    case 1:
      return kind == KIND_RAM;
    case 2:
      return kind == KIND_TMR_CFG;
    case 4:
      return t->control;
    default:
      return kind == KIND_TMR || kind == KIND_TMR_CFG || kind == KIND_RAM;
  }
}

/* Flip one bit of one copy or one used word, kind 0 tmr, 1 ram, 2 cfg, 3 all, 4 control */
static int upset_flip(int want) {
  int pool = 0;
  int pick;
  int i;
  struct target *t = NULL;
  vpiHandle h;
  s_vpi_value value;
  s_vpi_vecval vec[VEC_WORDS];
  int words;
  int bit;
  int index;

  scan_design();
  for (i = 0; i < target_count; i++) {
    if (kind_matches(want, &targets[i])) {
      pool++;
    }
  }
  if (pool == 0) {
    return -1;
  }
  pick = (int)(draw() % (unsigned)pool);
  for (i = 0; i < target_count; i++) {
    if (kind_matches(want, &targets[i])) {
      if (pick == 0) {
        t = &targets[i];
        break;
      }
      pick--;
    }
  }
  if (t->mem) {
    int limit = t->words < ram_used_words ? t->words : ram_used_words;
    index = (int)(draw() % (unsigned)limit);
    h = vpi_handle_by_index(t->mem, index);
  } else {
    index = (int)(draw() % 3u);
    h = t->copy[index];
  }
  if (!h || t->width > MAX_WIDTH) {
    return -1;
  }
  bit = (int)(draw() % (unsigned)t->width);
  value.format = vpiVectorVal;
  vpi_get_value(h, &value);
  words = (t->width + 31) / 32;
  memcpy(vec, value.value.vector, (size_t)words * sizeof vec[0]);
  vec[bit / 32].aval ^= 1u << (bit % 32);
  put_word(h, t->width, vec);
  upset_count++;
  vpi_printf("upset %d: %s %s[%d] bit %d\n", upset_count, t->name, t->mem ? "mem" : "copy",
             index, bit);
  return t->mem ? 1 : 0;
}

/* Write one value into all three copies of active configuration word index */
static int cfg_force(int index, unsigned value) {
  char key[64];
  s_vpi_vecval vec[VEC_WORDS];
  int i;
  int c;

  scan_design();
  snprintf(key, sizeof key, ".u_cfg.u_active.g_word[%d].", index);
  for (i = 0; i < target_count; i++) {
    if (targets[i].mem || !strstr(targets[i].name, key)) {
      continue;
    }
    memset(vec, 0, sizeof vec);
    vec[0].aval = value;
    for (c = 0; c < 3; c++) {
      put_word(targets[i].copy[c], targets[i].width, vec);
    }
    vpi_printf("forced %s to %x in all three copies\n", targets[i].name, value);
    return 0;
  }
  return -1;
}

/* Match a name against a glob with * and ? */
static int glob_match(const char *pattern, const char *name) {
  const char *star = NULL;
  const char *resume = NULL;

  while (*name) {
    if (*pattern == '*') {
      star = pattern++;
      resume = name;
    } else if (*pattern == '?' || *pattern == *name) {
      pattern++;
      name++;
    } else if (star) {
      pattern = star + 1;
      name = ++resume;
    } else {
      return 0;
    }
  }
  while (*pattern == '*') {
    pattern++;
  }
  return *pattern == '\0';
}

/* Match a glob against a target. A plain target needs a glob that ends in its
   variable name, so the patterns of the triplet groups never reach it. */
static int target_match(const char *glob, const struct target *t) {
  size_t glob_length;
  size_t name_length;

  if (t->plain) {
    glob_length = strlen(glob);
    name_length = strlen(t->plain);
    if (glob_length <= name_length || glob[glob_length - name_length - 1] != '.' ||
        strcmp(glob + glob_length - name_length, t->plain) != 0) {
      return 0;
    }
  }
  return glob_match(glob, t->name);
}

/* Split off an optional word range "@FIRST-LAST" or "@WORD" from one glob */
static void word_range(char *glob, int *first, int *last) {
  char *at = strchr(glob, '@');

  *first = 0;
  *last = -1;
  if (!at) {
    return;
  }
  *at = '\0';
  if (sscanf(at + 1, "%d-%d", first, last) == 1) {
    *last = *first;
  }
}

/* Match a name against a comma-separated list of globs, and give the word
   range of the first glob that matches */
static int list_match(const char *patterns, const struct target *t, int *first, int *last) {
  char one[NAME_LEN];
  const char *start = patterns;
  const char *comma;
  size_t length;

  while (*start) {
    comma = strchr(start, ',');
    length = comma ? (size_t)(comma - start) : strlen(start);
    if (length > 0 && length < sizeof one) {
      memcpy(one, start, length);
      one[length] = '\0';
      word_range(one, first, last);
      if (target_match(one, t)) {
        return 1;
      }
    }
    if (!comma) {
      break;
    }
    start = comma + 1;
  }
  return 0;
}

/* Targets of the last name pattern, with their own generator */
static int *named_pool;
static int *named_first;
static int *named_last;
static int named_count;
static int named_hit = -1;
static char named_pattern[NAME_LEN];
static unsigned long long named_state = 1;

static unsigned named_draw(void) {
  named_state = named_state * 6364136223846793005ULL + 1442695040888963407ULL;
  return (unsigned)(named_state >> 33);
}

static void named_select(const char *patterns) {
  int i;

  scan_design();
  if (named_pool && strcmp(patterns, named_pattern) == 0) {
    return;
  }
  int first;
  int last;

  if (!named_pool) {
    named_pool = (int *)calloc(MAX_TARGETS, sizeof *named_pool);
    named_first = (int *)calloc(MAX_TARGETS, sizeof *named_first);
    named_last = (int *)calloc(MAX_TARGETS, sizeof *named_last);
  }
  named_count = 0;
  for (i = 0; i < target_count; i++) {
    if (targets[i].width <= MAX_WIDTH && list_match(patterns, &targets[i], &first, &last)) {
      named_first[named_count] = first;
      named_last[named_count] = last;
      named_pool[named_count++] = i;
    }
  }
  snprintf(named_pattern, sizeof named_pattern, "%s", patterns);
}

/* Count the targets of each glob of a list, and return 0 if one matches nothing */
static int every_glob_matches(const char *patterns) {
  char one[NAME_LEN];
  const char *start = patterns;
  const char *comma;
  size_t length;
  int all = 1;
  int count;
  int first;
  int last;
  int i;

  while (*start) {
    comma = strchr(start, ',');
    length = comma ? (size_t)(comma - start) : strlen(start);
    if (length >= sizeof one) {
      length = sizeof one - 1;
    }
    memcpy(one, start, length);
    one[length] = '\0';
    word_range(one, &first, &last);
    count = 0;
    for (i = 0; i < target_count; i++) {
      count += targets[i].width <= MAX_WIDTH && target_match(one, &targets[i]);
    }
    vpi_printf("upset pattern part %s: %d targets\n", one, count);
    all = all && count > 0;
    if (!comma) {
      break;
    }
    start = comma + 1;
  }
  return all;
}

/* Select the targets of a pattern, seed its generator and report the match.
   Every glob of the list must match, so a renamed group is never left out. */
static int upset_match(const char *patterns, int seed) {
  int triplets = 0;
  int words = 0;
  int i;

  /* Report a pattern once, as single upsets repeat it many times */
  named_state = (unsigned long long)(unsigned)seed * 2654435761ULL + 977ULL;
  if (named_pool && strcmp(patterns, named_pattern) == 0) {
    return named_count;
  }
  named_select(patterns);
  if (!every_glob_matches(patterns)) {
    named_count = 0;
    return 0;
  }
  for (i = 0; i < named_count; i++) {
    const struct target *t = &targets[named_pool[i]];
    if (t->mem) {
      words += t->kind == KIND_RAM && t->words > ram_used_words ? ram_used_words : t->words;
    } else if (t->plain) {
      words++;
    } else {
      triplets++;
    }
  }
  vpi_printf("upset pattern %s: %d targets, %d triplets and %d memory words\n", patterns,
             named_count, triplets, words);
  for (i = 0; i < named_count && i < 8; i++) {
    vpi_printf("  %s\n", targets[named_pool[i]].name);
  }
  if (named_count > 8) {
    vpi_printf("  and %d more\n", named_count - 8);
  }
  return named_count;
}

/* Flip one bit of one copy or one stored word of a pattern's targets. Returns 0
   for a triplet copy, 1 for a memory word and -1 when nothing matches. */
static int upset_named(const char *patterns) {
  struct target *t;
  vpiHandle h;
  s_vpi_value value;
  s_vpi_vecval vec[VEC_WORDS];
  int index;
  int bit;
  int limit;
  int first;
  int pick;

  named_select(patterns);
  if (named_count == 0) {
    return -1;
  }
  pick = (int)(named_draw() % (unsigned)named_count);
  named_hit = named_pool[pick];
  t = &targets[named_hit];
  if (t->mem) {
    limit = t->kind == KIND_RAM && t->words > ram_used_words ? ram_used_words : t->words;
    first = named_first[pick] < limit ? named_first[pick] : limit - 1;
    if (named_last[pick] >= first && named_last[pick] < limit) {
      limit = named_last[pick] + 1;
    }
    index = first + (int)(named_draw() % (unsigned)(limit - first));
    h = vpi_handle_by_index(t->mem, index);
  } else if (t->plain) {
    index = (int)(named_draw() % 1u);
    h = t->copy[0];
  } else {
    index = (int)(named_draw() % 3u);
    h = t->copy[index];
  }
  if (!h) {
    return -1;
  }
  bit = (int)(named_draw() % (unsigned)t->width);
  value.format = vpiVectorVal;
  vpi_get_value(h, &value);
  memcpy(vec, value.value.vector, (size_t)((t->width + 31) / 32) * sizeof vec[0]);
  vec[bit / 32].aval ^= 1u << (bit % 32);
  put_word(h, t->width, vec);
  upset_count++;
  vpi_printf("upset %d: %s %s[%d] bit %d\n", upset_count, t->name,
             t->plain ? "plain" : (t->mem ? "mem" : "copy"), index, bit);
  return t->plain ? 2 : (t->mem ? 1 : 0);
}

/* Read a one-bit signal by its full name, 1 when it is high */
static int signal_high(const char *name) {
  static char last_name[NAME_LEN];
  static vpiHandle last_handle;
  s_vpi_value value;

  if (!last_handle || strcmp(name, last_name) != 0) {
    last_handle = vpi_handle_by_name((PLI_BYTE8 *)name, NULL);
    snprintf(last_name, sizeof last_name, "%s", name);
  }
  if (!last_handle) {
    return -1;
  }
  value.format = vpiIntVal;
  vpi_get_value(last_handle, &value);
  return value.value.integer != 0;
}

static double wall_seconds(void) {
  struct timespec now;
  clock_gettime(CLOCK_MONOTONIC, &now);
  return (double)now.tv_sec + 1e-9 * (double)now.tv_nsec;
}

/* Say whether the target of the last upset by pattern matches a glob */
static int upset_last_matches(const char *glob) {
  return named_hit >= 0 && target_match(glob, &targets[named_hit]);
}

/* Entry points for DPI */
#ifdef __cplusplus
extern "C" {
#endif
int tb_mem_clear(void) { return mem_clear(); }

void tb_upset_seed(int seed, int used_words) {
  upset_state = (unsigned long long)(unsigned)seed * 2654435761ULL + 12345ULL;
  if (used_words > 0) {
    ram_used_words = used_words;
  }
}

int tb_upset_flip(int kind) { return upset_flip(kind); }

int tb_cfg_force(int index, int value) { return cfg_force(index, (unsigned)value); }

int tb_upset_match(const char *pattern, int seed) { return upset_match(pattern, seed); }

int tb_upset_named(const char *pattern) { return upset_named(pattern); }

int tb_upset_last_matches(const char *glob) { return upset_last_matches(glob); }

int tb_signal_high(const char *name) { return signal_high(name); }

double tb_wall_seconds(void) { return wall_seconds(); }

#ifdef __cplusplus
}
#endif

#ifdef TB_VPI_SYSTF
/* Entry points for simulators without DPI, as system tasks and functions */
static int arg_int(vpiHandle args) {
  vpiHandle arg = vpi_scan(args);
  s_vpi_value value;
  value.format = vpiIntVal;
  vpi_get_value(arg, &value);
  return value.value.integer;
}

static void return_int(int result) {
  vpiHandle call = vpi_handle(vpiSysTfCall, NULL);
  s_vpi_value value;
  value.format = vpiIntVal;
  value.value.integer = result;
  vpi_put_value(call, &value, NULL, vpiNoDelay);
}

static PLI_INT32 systf_mem_clear(PLI_BYTE8 *data) {
  (void)data;
  return_int(mem_clear());
  return 0;
}

static PLI_INT32 systf_upset_seed(PLI_BYTE8 *data) {
  vpiHandle call = vpi_handle(vpiSysTfCall, NULL);
  vpiHandle args = vpi_iterate(vpiArgument, call);
  int seed = arg_int(args);
  int used = arg_int(args);
  (void)data;
  vpi_free_object(args);
  tb_upset_seed(seed, used);
  return 0;
}

static PLI_INT32 systf_upset_flip(PLI_BYTE8 *data) {
  vpiHandle call = vpi_handle(vpiSysTfCall, NULL);
  vpiHandle args = vpi_iterate(vpiArgument, call);
  int kind = arg_int(args);
  (void)data;
  vpi_free_object(args);
  return_int(upset_flip(kind));
  return 0;
}

static PLI_INT32 systf_cfg_force(PLI_BYTE8 *data) {
  vpiHandle call = vpi_handle(vpiSysTfCall, NULL);
  vpiHandle args = vpi_iterate(vpiArgument, call);
  int index = arg_int(args);
  int value = arg_int(args);
  (void)data;
  vpi_free_object(args);
  return_int(cfg_force(index, (unsigned)value));
  return 0;
}

static void arg_string(vpiHandle args, char *text, size_t size) {
  vpiHandle arg = vpi_scan(args);
  s_vpi_value value;
  value.format = vpiStringVal;
  vpi_get_value(arg, &value);
  snprintf(text, size, "%s", value.value.str ? value.value.str : "");
}

static PLI_INT32 systf_upset_match(PLI_BYTE8 *data) {
  vpiHandle call = vpi_handle(vpiSysTfCall, NULL);
  vpiHandle args = vpi_iterate(vpiArgument, call);
  char pattern[NAME_LEN];
  int seed;
  (void)data;
  arg_string(args, pattern, sizeof pattern);
  seed = arg_int(args);
  vpi_free_object(args);
  return_int(upset_match(pattern, seed));
  return 0;
}

static PLI_INT32 systf_upset_named(PLI_BYTE8 *data) {
  vpiHandle call = vpi_handle(vpiSysTfCall, NULL);
  vpiHandle args = vpi_iterate(vpiArgument, call);
  char pattern[NAME_LEN];
  (void)data;
  arg_string(args, pattern, sizeof pattern);
  vpi_free_object(args);
  return_int(upset_named(pattern));
  return 0;
}

static PLI_INT32 systf_upset_last_matches(PLI_BYTE8 *data) {
  vpiHandle call = vpi_handle(vpiSysTfCall, NULL);
  vpiHandle args = vpi_iterate(vpiArgument, call);
  char glob[NAME_LEN];
  (void)data;
  arg_string(args, glob, sizeof glob);
  vpi_free_object(args);
  return_int(upset_last_matches(glob));
  return 0;
}

static PLI_INT32 systf_signal_high(PLI_BYTE8 *data) {
  vpiHandle call = vpi_handle(vpiSysTfCall, NULL);
  vpiHandle args = vpi_iterate(vpiArgument, call);
  char name[NAME_LEN];
  (void)data;
  arg_string(args, name, sizeof name);
  vpi_free_object(args);
  return_int(signal_high(name));
  return 0;
}

static PLI_INT32 systf_wall(PLI_BYTE8 *data) {
  vpiHandle call = vpi_handle(vpiSysTfCall, NULL);
  s_vpi_value value;
  (void)data;
  value.format = vpiRealVal;
  value.value.real = wall_seconds();
  vpi_put_value(call, &value, NULL, vpiNoDelay);
  return 0;
}

static PLI_INT32 sized_int(PLI_BYTE8 *data) {
  (void)data;
  return 32;
}

static void register_one(const char *name, PLI_INT32 (*call)(PLI_BYTE8 *), int type, int ftype) {
  s_vpi_systf_data tf;
  memset(&tf, 0, sizeof tf);
  tf.type = type;
  tf.sysfunctype = ftype;
  tf.tfname = (PLI_BYTE8 *)name;
  tf.calltf = call;
  tf.sizetf = ftype == vpiIntFunc ? sized_int : NULL;
  vpi_register_systf(&tf);
}

static void register_all(void) {
  register_one("$tb_mem_clear", systf_mem_clear, vpiSysFunc, vpiIntFunc);
  register_one("$tb_upset_seed", systf_upset_seed, vpiSysTask, 0);
  register_one("$tb_upset_flip", systf_upset_flip, vpiSysFunc, vpiIntFunc);
  register_one("$tb_cfg_force", systf_cfg_force, vpiSysFunc, vpiIntFunc);
  register_one("$tb_upset_match", systf_upset_match, vpiSysFunc, vpiIntFunc);
  register_one("$tb_upset_named", systf_upset_named, vpiSysFunc, vpiIntFunc);
  register_one("$tb_upset_last_matches", systf_upset_last_matches, vpiSysFunc, vpiIntFunc);
  register_one("$tb_signal_high", systf_signal_high, vpiSysFunc, vpiIntFunc);
  register_one("$tb_wall_seconds", systf_wall, vpiSysFunc, vpiRealFunc);
}

void (*vlog_startup_routines[])(void) = {register_all, 0};
#endif
