#include "../../include/mlw_tm_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

enum { HEADER_RO = 0, HEADER_RW = 1, HEADER_RWC = 2 };

typedef struct {
  const char *name;
  unsigned offset;
  unsigned reset_value;
  unsigned field_mask;
  int access;
} header_register_t;

/* Walk every register instance of one build in address order of the table. */
static int header_lookup(int index, unsigned ports, unsigned classes, unsigned cells,
                         unsigned exact_victim, header_register_t *entry) {
  const unsigned queues = ports * classes;
  int position = 0;
  unsigned item;

#define HEADER_ITEM(NAME, OFFSET, RESET, MASK, ACCESS) \
  do {                                                 \
    if (position == index) {                           \
      entry->name = (NAME);                            \
      entry->offset = (OFFSET);                        \
      entry->reset_value = (RESET);                    \
      entry->field_mask = (MASK);                      \
      entry->access = (ACCESS);                        \
      return 1;                                        \
    }                                                  \
    position++;                                        \
  } while (0)

  /* GLOBAL */
  HEADER_ITEM("ID", MLW_TM_ID_OFFSET, MLW_TM_ID_RESET, MLW_TM_ID_VALUE_MASK, HEADER_RO);
  HEADER_ITEM("BUILD", MLW_TM_BUILD_OFFSET,
              MLW_TM_BUILD_RESET(ports, classes, cells, exact_victim),
              MLW_TM_BUILD_NUM_PORTS_MASK | MLW_TM_BUILD_NUM_CLASSES_MASK |
                  MLW_TM_BUILD_NUM_CELLS_MASK | MLW_TM_BUILD_EXACT_VICTIM_MASK,
              HEADER_RO);
  HEADER_ITEM("CONTROL", MLW_TM_CONTROL_OFFSET, MLW_TM_CONTROL_RESET,
              MLW_TM_CONTROL_PUSHOUT_ENABLE_MASK, HEADER_RW);
  HEADER_ITEM("FREE_CELLS", MLW_TM_FREE_CELLS_OFFSET, MLW_TM_FREE_CELLS_RESET(cells),
              MLW_TM_FREE_CELLS_FREE_MASK, HEADER_RO);
  HEADER_ITEM("FREE_ENTRIES", MLW_TM_FREE_ENTRIES_OFFSET, MLW_TM_FREE_ENTRIES_RESET(cells),
              MLW_TM_FREE_ENTRIES_FREE_MASK, HEADER_RO);
  HEADER_ITEM("HELD_CELLS", MLW_TM_HELD_CELLS_OFFSET, MLW_TM_HELD_CELLS_RESET(ports, cells),
              MLW_TM_HELD_CELLS_HELD_MASK, HEADER_RO);
  HEADER_ITEM("HELD_ENTRIES", MLW_TM_HELD_ENTRIES_OFFSET,
              MLW_TM_HELD_ENTRIES_RESET(ports, cells), MLW_TM_HELD_ENTRIES_HELD_MASK, HEADER_RO);
  HEADER_ITEM("MAX_QUEUE", MLW_TM_MAX_QUEUE_OFFSET, MLW_TM_MAX_QUEUE_RESET,
              MLW_TM_MAX_QUEUE_QUEUE_MASK | MLW_TM_MAX_QUEUE_KEY_MASK, HEADER_RO);

  /* PER CLASS */
  for (item = 0; item < classes; item++) {
    HEADER_ITEM("CLASS_LIMIT", MLW_TM_CLASS_LIMIT_OFFSET(item), MLW_TM_CLASS_LIMIT_RESET(cells),
                MLW_TM_CLASS_LIMIT_CELLS_MASK, HEADER_RW);
  }
  for (item = 0; item < classes; item++) {
    HEADER_ITEM("QUANTUM", MLW_TM_QUANTUM_OFFSET(item), MLW_TM_QUANTUM_RESET,
                MLW_TM_QUANTUM_BYTES_MASK, HEADER_RW);
  }

  /* PER QUEUE */
  for (item = 0; item < queues; item++) {
    HEADER_ITEM("RESERVE", MLW_TM_RESERVE_OFFSET(item),
                MLW_TM_RESERVE_RESET(ports, classes, cells, item), MLW_TM_RESERVE_CELLS_MASK,
                HEADER_RW);
  }
  for (item = 0; item < queues; item++) {
    HEADER_ITEM("DROP_COUNT", MLW_TM_DROP_COUNT_OFFSET(item), MLW_TM_DROP_COUNT_RESET,
                MLW_TM_DROP_COUNT_COUNT_MASK, HEADER_RWC);
  }
  for (item = 0; item < queues; item++) {
    HEADER_ITEM("PUSHOUT_COUNT", MLW_TM_PUSHOUT_COUNT_OFFSET(item), MLW_TM_PUSHOUT_COUNT_RESET,
                MLW_TM_PUSHOUT_COUNT_COUNT_MASK, HEADER_RWC);
  }
  for (item = 0; item < queues; item++) {
    HEADER_ITEM("WATERMARK", MLW_TM_WATERMARK_OFFSET(item), MLW_TM_WATERMARK_RESET,
                MLW_TM_WATERMARK_CELLS_MASK, HEADER_RWC);
  }

  /* PER PORT */
  for (item = 0; item < ports; item++) {
    HEADER_ITEM("RX_FRAMES", MLW_TM_RX_FRAMES_OFFSET(item), MLW_TM_RX_FRAMES_RESET,
                MLW_TM_RX_FRAMES_COUNT_MASK, HEADER_RWC);
    HEADER_ITEM("TX_FRAMES", MLW_TM_TX_FRAMES_OFFSET(item), MLW_TM_TX_FRAMES_RESET,
                MLW_TM_TX_FRAMES_COUNT_MASK, HEADER_RWC);
    HEADER_ITEM("ERROR_DEST", MLW_TM_ERROR_DEST_OFFSET(item), MLW_TM_ERROR_DEST_RESET,
                MLW_TM_ERROR_DEST_COUNT_MASK, HEADER_RWC);
    HEADER_ITEM("ERROR_LENGTH", MLW_TM_ERROR_LENGTH_OFFSET(item), MLW_TM_ERROR_LENGTH_RESET,
                MLW_TM_ERROR_LENGTH_COUNT_MASK, HEADER_RWC);
    HEADER_ITEM("ERROR_KEEP", MLW_TM_ERROR_KEEP_OFFSET(item), MLW_TM_ERROR_KEEP_RESET,
                MLW_TM_ERROR_KEEP_COUNT_MASK, HEADER_RWC);
  }

#undef HEADER_ITEM
  return 0;
}

int mlw_csr_header_register(int index, int ports, int classes, int cells, int exact_victim,
                            int *offset, int *reset_value, int *field_mask, int *access) {
  header_register_t entry;
  if (!header_lookup(index, (unsigned)ports, (unsigned)classes, (unsigned)cells,
                     (unsigned)exact_victim, &entry)) {
    return 0;
  }
  *offset = (int)entry.offset;
  *reset_value = (int)entry.reset_value;
  *field_mask = (int)entry.field_mask;
  *access = entry.access;
  return 1;
}

const char *mlw_csr_header_name(int index, int ports, int classes, int cells) {
  header_register_t entry;
  if (!header_lookup(index, (unsigned)ports, (unsigned)classes, (unsigned)cells, 0u, &entry)) {
    return "";
  }
  return entry.name;
}

#ifdef __cplusplus
}
#endif
