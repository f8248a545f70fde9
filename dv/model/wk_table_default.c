/* Default interleaver tables: the binary bank, then the double-binary bank */
#include "wk_model.h"

static const int default_table[2 * WK_TABLE_ENTRIES][5] = {
#include "wk_table_default.inc"
};

static int read_entry(int row, wk_entry *entry) {
  entry->p = default_table[row][0];
  for (int r = 0; r < 4; r++) entry->q[r] = default_table[row][1 + r];
  return 0;
}

int wk_tbl_default(int index, wk_entry *entry) {
  if (index < 0 || index >= WK_TABLE_ENTRIES) return -1;
  return read_entry(index, entry);
}

int wk_db_tbl_default(int index, wk_entry *entry) {
  if (index < 0 || index >= WK_TABLE_ENTRIES) return -1;
  return read_entry(WK_TABLE_ENTRIES + index, entry);
}
