// Sorts of signed and unsigned keys at every size
#include "rt.h"

#define COUNT 48

static int64_t wide[COUNT];
static uint32_t word[COUNT];
static int16_t half[COUNT];
static int8_t narrow[COUNT];
static uint8_t order[COUNT];
volatile int64_t checksum;

// Insertion sort of doublewords, on a copy made in place
static void sort_wide(int64_t *a, int n) {
  for (int i = 1; i < n; i++) {
    int64_t key = a[i];
    int j = i - 1;
    for (; j >= 0 && a[j] > key; j--) a[j + 1] = a[j];
    a[j + 1] = key;
  }
}

// Shell sort of unsigned words
static void sort_word(uint32_t *a, int n) {
  for (int gap = n / 2; gap > 0; gap /= 2) {
    for (int i = gap; i < n; i++) {
      uint32_t key = a[i];
      int j = i;
      for (; j >= gap && a[j - gap] > key; j -= gap) a[j] = a[j - gap];
      a[j] = key;
    }
  }
}

// Bottom-up merge sort of signed halves through a scratch buffer
static void sort_half(int16_t *a, int n) {
  static int16_t scratch[COUNT];
  for (int width = 1; width < n; width *= 2) {
    for (int low = 0; low < n; low += 2 * width) {
      int mid = low + width < n ? low + width : n;
      int high = low + 2 * width < n ? low + 2 * width : n;
      int i = low, j = mid, k = low;
      while (i < mid && j < high) scratch[k++] = a[i] <= a[j] ? a[i++] : a[j++];
      while (i < mid) scratch[k++] = a[i++];
      while (j < high) scratch[k++] = a[j++];
    }
    for (int k = 0; k < n; k++) a[k] = scratch[k];
  }
}

// Counting sort of signed bytes, and an index sort by the bytes
static void sort_narrow(int8_t *a, uint8_t *index, int n) {
  static uint16_t counts[256];
  int k = 0;
  for (int v = 0; v < 256; v++) counts[v] = 0;
  for (int i = 0; i < n; i++) counts[(uint8_t)(a[i] + 128)]++;
  for (int v = 0; v < 256; v++)
    for (int c = counts[v]; c > 0; c--) a[k++] = (int8_t)(v - 128);
  for (int i = 1; i < n; i++) {
    uint8_t key = index[i];
    int j = i - 1;
    for (; j >= 0 && a[index[j]] > a[key]; j--) index[j + 1] = index[j];
    index[j + 1] = key;
  }
}

int main(void) {
  int errors = 0;
  int64_t before = 0, after = 0;

  for (int round = 0; round < 2; round++) {
    for (int i = 0; i < COUNT; i++) {
      uint64_t r = rt_random();
      wide[i] = (int64_t)r >> rt_below(40);
      word[i] = (uint32_t)(r >> 17);
      half[i] = (int16_t)(r >> 3);
      narrow[i] = (int8_t)(r >> 29);
      order[i] = (uint8_t)(COUNT - 1 - i);
      before += wide[i] + word[i] + half[i] + narrow[i];
    }

    sort_wide(wide, COUNT);
    sort_word(word, COUNT);
    sort_half(half, COUNT);
    sort_narrow(narrow, order, COUNT);

    for (int i = 0; i < COUNT; i++) {
      after += wide[i] + word[i] + half[i] + narrow[i];
      if (i > 0) {
        errors += wide[i - 1] > wide[i];
        errors += word[i - 1] > word[i];
        errors += half[i - 1] > half[i];
        errors += narrow[i - 1] > narrow[i];
        errors += narrow[order[i - 1]] > narrow[order[i]];
      }
    }
  }

  checksum = after;
  return errors != 0 || before != after;
}
