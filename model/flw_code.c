/* =============================================================================
 * flw_code.c : code tables of the read-path model
 * ========================================================================== */

#include "flw_code_tables.h"
#include "flw_model.h"

#if FLW_CODE_COLUMNS != FLW_COLUMNS || FLW_CODE_LAYERS != FLW_LAYERS || FLW_CODE_Z != FLW_Z
#error "code tables do not match the model geometry"
#endif

int flw_code_load(void)
{
  flw_h_clear();
  for (int e = 0; e < FLW_CODE_EDGES; e++) {
    if (flw_h_add(flw_code_schedule[e][0], flw_code_schedule[e][1], flw_code_schedule[e][2]) != 0) {
      return -1;
    }
  }
  return 0;
}

int flw_code_position(int layer, int column)
{
  int start = flw_code_layer_start[layer];

  for (int p = 0; p < flw_code_layer_length[layer]; p++) {
    if (flw_code_schedule[start + p][1] == column) {
      return p;
    }
  }
  return -1;
}

int flw_code_edges(void)
{
  return FLW_CODE_EDGES;
}

int flw_code_layer_start_of(int layer)
{
  return flw_code_layer_start[layer];
}

int flw_code_layer_length_of(int layer)
{
  return flw_code_layer_length[layer];
}

void flw_code_edge(int index, int *layer, int *column, int *shift)
{
  *layer = flw_code_schedule[index][0];
  *column = flw_code_schedule[index][1];
  *shift = flw_code_schedule[index][2];
}

/* Layers and shifts of a column in group order, returns the weight */
int flw_code_column(int column, int layers[3], int shifts[3])
{
  int weight = 0;

  for (int g = 0; g < FLW_CODE_GROUPS; g++) {
    if (flw_code_column_circs[column][g][0]) {
      layers[weight] = flw_code_column_circs[column][g][1];
      shifts[weight] = flw_code_column_circs[column][g][2];
      weight++;
    }
  }
  return weight;
}
