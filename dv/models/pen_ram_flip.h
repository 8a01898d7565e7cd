// ============================================================================
// pen_ram_flip.h : SRAM bit-flip injection for the testbench
// ============================================================================

#ifndef PEN_RAM_FLIP_H
#define PEN_RAM_FLIP_H

// Arrays are the RAM wrapper instances (pen_ram_sp, pen_ram_tp), named by
// hierarchical path, with depth and width of the stored codeword. The calls
// are valid once the model has been evaluated at time zero.
int         pen_ram_count();
const char* pen_ram_name(int array);
int         pen_ram_depth(int array);
int         pen_ram_width(int array);

// First array whose path contains the text, or -1
int pen_ram_find(const char* text);

// Inverts one stored bit; the change is seen by the next read
void pen_ram_flip(int array, int word, int bit);

// Returns one stored bit
int pen_ram_peek(int array, int word, int bit);

#endif
