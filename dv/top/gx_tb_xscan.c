// Unknown values in one instant of a value dump, against a list of waived signals

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_DEPTH 64
#define MAX_WAIVERS 1024

typedef struct {
  char *code;
  char *name;
} signal_t;

typedef struct {
  char pattern[1100];
  char reason[1100];
  long hits;
} waiver_t;

static waiver_t waivers[MAX_WAIVERS];
static int waiver_count;
static signal_t *signals;
static long signal_count;
static long signal_capacity;

// Only '*' is special, so that the brackets of generate scopes match as written
static int glob(const char *pattern, const char *text) {
  if (*pattern == 0) return *text == 0;
  if (*pattern == '*') {
    for (const char *rest = text;; rest++) {
      if (glob(pattern + 1, rest)) return 1;
      if (*rest == 0) return 0;
    }
  }
  return *pattern == *text && glob(pattern + 1, text + 1);
}

// A pattern without a dot names a signal in any scope
static int matches(const char *pattern, const char *name) {
  const char *leaf = strrchr(name, '.');
  if (strchr(pattern, '.') == NULL) return glob(pattern, leaf ? leaf + 1 : name);
  return glob(pattern, name);
}

static char **groups;
static int group_count;

// Generate indices are dropped, so that one line stands for the signal in every tile and port
static void report_group(const char *name, int limit) {
  char group[4096];
  size_t used = 0;
  for (const char *c = name; *c && used + 4 < sizeof(group); c++) {
    if (*c == '[' && c[1] >= '0' && c[1] <= '9') {
      const char *close = strchr(c, ']');
      if (close) {
        memcpy(group + used, "[*]", 3);
        used += 3;
        c = close;
        continue;
      }
    }
    group[used++] = *c;
  }
  group[used] = 0;
  for (int g = 0; g < group_count; g++)
    if (strcmp(groups[g], group) == 0) return;
  if (group_count >= limit) return;
  groups = realloc(groups, (size_t)(group_count + 1) * sizeof(char *));
  groups[group_count++] = strdup(group);
  printf("xscan: unknown after reset: %s\n", group);
}

static int read_waivers(const char *path) {
  FILE *file = fopen(path, "r");
  char line[1100];
  waiver_count = 0;
  if (!file) {
    printf("xscan: cannot read the waiver list %s\n", path);
    return -1;
  }
  while (fgets(line, sizeof(line), file)) {
    char *text = line;
    char *space;
    text[strcspn(text, "\r\n")] = 0;
    while (*text == ' ' || *text == '\t') text++;
    if (*text == 0 || *text == '#') continue;
    space = strpbrk(text, " \t");
    if (!space) {
      printf("xscan: waiver without a reason: %s\n", text);
      fclose(file);
      return -1;
    }
    if (waiver_count == MAX_WAIVERS) {
      printf("xscan: more than %d waivers\n", MAX_WAIVERS);
      fclose(file);
      return -1;
    }
    *space = 0;
    space++;
    while (*space == ' ' || *space == '\t') space++;
    if (*space == 0) {
      printf("xscan: waiver without a reason: %s\n", text);
      fclose(file);
      return -1;
    }
    snprintf(waivers[waiver_count].pattern, sizeof(waivers[0].pattern), "%s", text);
    snprintf(waivers[waiver_count].reason, sizeof(waivers[0].reason), "%s", space);
    waivers[waiver_count].hits = 0;
    waiver_count++;
  }
  fclose(file);
  return 0;
}

static void add_signal(const char *code, const char *name) {
  if (signal_count == signal_capacity) {
    signal_capacity = signal_capacity ? 2 * signal_capacity : 65536;
    signals = realloc(signals, (size_t)signal_capacity * sizeof(signal_t));
  }
  signals[signal_count].code = strdup(code);
  signals[signal_count].name = strdup(name);
  signal_count++;
}

static int by_code(const void *a, const void *b) {
  return strcmp(((const signal_t *)a)->code, ((const signal_t *)b)->code);
}

static void free_signals(void) {
  for (long i = 0; i < signal_count; i++) {
    free(signals[i].code);
    free(signals[i].name);
  }
  free(signals);
  signals = NULL;
  signal_count = 0;
  signal_capacity = 0;
}

// One unknown value: counted under every name that shares its code
static void classify(const char *code, int limit, long *unknown, long *waived,
                     long *unwaived) {
  signal_t key = {(char *)code, NULL};
  signal_t *found = bsearch(&key, signals, (size_t)signal_count, sizeof(signal_t), by_code);
  if (!found) {
    printf("xscan: value for undeclared code %s\n", code);
    (*unwaived)++;
    return;
  }
  while (found > signals && strcmp((found - 1)->code, code) == 0) found--;
  for (; found < signals + signal_count && strcmp(found->code, code) == 0; found++) {
    int hit = -1;
    (*unknown)++;
    for (int w = 0; w < waiver_count && hit < 0; w++)
      if (matches(waivers[w].pattern, found->name)) hit = w;
    if (hit >= 0) {
      waivers[hit].hits++;
      (*waived)++;
    } else {
      report_group(found->name, limit);
      (*unwaived)++;
    }
  }
}

// One whitespace-separated word of any length, because a wide vector's value can run past any
// fixed buffer. Returns NULL at the end of the file.
static char *read_word(FILE *file, char **buffer, size_t *size) {
  int c;
  size_t used = 0;
  do {
    c = getc(file);
  } while (c == ' ' || c == '\t' || c == '\n' || c == '\r');
  if (c == EOF) return NULL;
  while (c != EOF && c != ' ' && c != '\t' && c != '\n' && c != '\r') {
    if (used + 1 >= *size) {
      *size = *size ? 2 * *size : 4096;
      *buffer = realloc(*buffer, *size);
    }
    (*buffer)[used++] = (char)c;
    c = getc(file);
  }
  (*buffer)[used] = 0;
  return *buffer;
}

// Returns the number of signals with an X or Z bit that no waiver names, or -1 when the dump or
// the list cannot be read. Up to `limit` groups of unwaived signals are printed.
int gx_xscan(const char *vcd_path, const char *waiver_path, int limit) {
  FILE *file;
  char *scope[MAX_DEPTH];
  int depth = 0;
  char word[4096];
  int in_dump = 0;
  int dump_seen = 0;
  long values = 0;
  long unknown = 0;
  long waived = 0;
  long unwaived = 0;

  if (read_waivers(waiver_path) < 0) return -1;
  file = fopen(vcd_path, "r");
  if (!file) {
    printf("xscan: cannot read the dump %s\n", vcd_path);
    return -1;
  }

  // Declarations: scopes and variables
  while (fscanf(file, "%4095s", word) == 1) {
    if (strcmp(word, "$scope") == 0) {
      char kind[256];
      char name[1024];
      if (fscanf(file, "%255s %1023s", kind, name) != 2 || depth == MAX_DEPTH) break;
      scope[depth++] = strdup(name);
    } else if (strcmp(word, "$upscope") == 0) {
      if (depth > 0) free(scope[--depth]);
    } else if (strcmp(word, "$var") == 0) {
      char kind[256];
      char code[256];
      char name[1024];
      char full[4096];
      size_t used = 0;
      int width;
      if (fscanf(file, "%255s %d %255s %1023s", kind, &width, code, name) != 4) break;
      full[0] = 0;
      for (int level = 0; level < depth && used < sizeof(full); level++) {
        used += (size_t)snprintf(full + used, sizeof(full) - used, "%s.", scope[level]);
      }
      if (used < sizeof(full)) snprintf(full + used, sizeof(full) - used, "%s", name);
      add_signal(code, full);
    } else if (strcmp(word, "$enddefinitions") == 0) {
      break;
    }
  }
  while (depth > 0) free(scope[--depth]);
  qsort(signals, (size_t)signal_count, sizeof(signal_t), by_code);

  // Values of the first $dumpvars section
  char *value = NULL;
  size_t value_size = 0;
  while (read_word(file, &value, &value_size) != NULL) {
    const char *word = value;
    if (!in_dump) {
      if (strcmp(word, "$dumpvars") == 0) {
        in_dump = 1;
        dump_seen = 1;
      }
      continue;
    }
    if (strcmp(word, "$end") == 0) break;
    values++;
    if (word[0] == 'b' || word[0] == 'B' || word[0] == 'r' || word[0] == 'R') {
      char code[256];
      if (fscanf(file, "%255s", code) != 1) break;
      if (word[0] != 'r' && word[0] != 'R' && strpbrk(word + 1, "xXzZ") != NULL)
        classify(code, limit, &unknown, &waived, &unwaived);
    } else if (strchr("xXzZ", word[0]) != NULL) {
      classify(word + 1, limit, &unknown, &waived, &unwaived);
    }
  }
  fclose(file);
  free(value);

  if (!dump_seen || values == 0) {
    printf("xscan: no values in %s\n", vcd_path);
    free_signals();
    return -1;
  }
  printf("xscan: %ld signals declared, %ld values, %ld with X or Z, %ld waived, %ld not waived\n", signal_count,
         values, unknown, waived, unwaived);
  for (int w = 0; w < waiver_count; w++)
    printf("xscan: waiver %s matched %ld signals (%s)\n", waivers[w].pattern, waivers[w].hits, waivers[w].reason);
  free_signals();
  for (int g = 0; g < group_count; g++) free(groups[g]);
  free(groups);
  groups = NULL;
  group_count = 0;
  return unwaived > 0x7FFFFFFF ? 0x7FFFFFFF : (int)unwaived;
}
