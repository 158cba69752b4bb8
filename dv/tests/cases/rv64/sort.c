// Insertion sort and quicksort of the same pseudo-random keys
#include <stdint.h>

#define KEYS 96

static int64_t keys_a[KEYS];
static int64_t keys_b[KEYS];

static void insertion_sort(int64_t *data, int count) {
  for (int i = 1; i < count; i++) {
    int64_t key = data[i];
    int j = i - 1;
    while (j >= 0 && data[j] > key) {
      data[j + 1] = data[j];
      j--;
    }
    data[j + 1] = key;
  }
}

static void quick_sort(int64_t *data, int low, int high) {
  while (low < high) {
    int64_t pivot = data[(low + high) / 2];
    int i = low;
    int j = high;
    while (i <= j) {
      while (data[i] < pivot) i++;
      while (data[j] > pivot) j--;
      if (i <= j) {
        int64_t swap = data[i];
        data[i] = data[j];
        data[j] = swap;
        i++;
        j--;
      }
    }
    if (j - low < high - i) {
      quick_sort(data, low, j);
      low = i;
    } else {
      quick_sort(data, i, high);
      high = j;
    }
  }
}

int main(void) {
  uint64_t seed = 12345;
  for (int i = 0; i < KEYS; i++) {
    seed ^= seed << 13;
    seed ^= seed >> 7;
    seed ^= seed << 17;
    keys_a[i] = (int64_t)(seed % 2001) - 1000;
    keys_b[i] = keys_a[i];
  }
  insertion_sort(keys_a, KEYS);
  quick_sort(keys_b, 0, KEYS - 1);

  int errors = 0;
  for (int i = 0; i < KEYS; i++) {
    if (keys_a[i] != keys_b[i]) errors++;
    if (i > 0 && keys_a[i - 1] > keys_a[i]) errors++;
  }
  return errors;
}
