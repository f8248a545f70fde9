/* Default interleaver table */
#include "wk_model.h"

static const int default_table[WK_TABLE_ENTRIES][5] = {
#include "wk_table_default.inc"
};

int wk_tbl_default(int index, wk_entry *entry) {
  if (index < 0 || index >= WK_TABLE_ENTRIES) return -1;
  entry->p = default_table[index][0];
  for (int r = 0; r < 4; r++) entry->q[r] = default_table[index][1 + r];
  return 0;
}
