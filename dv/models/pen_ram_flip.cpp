// ============================================================================
// pen_ram_flip.cpp : SRAM bit-flip injection for the testbench
// ============================================================================

#include "pen_ram_flip.h"

#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "svdpi.h"

// Exported by pen_ram_array
extern "C" void pen_ram_store_flip(int word, int bit_index);
extern "C" int  pen_ram_store_peek(int word, int bit_index);

namespace {

// ============================================================================
// Registry
// ============================================================================

struct Store {
  std::string path;
  svScope     scope;
  int         depth;
  int         width;
};

struct Tile {
  std::string path;
  int         row_offset;
  int         bit_offset;
  int         depth;
  int         width;
  int         store;  // index into stores once resolved
};

struct Array {
  std::string       path;
  int               depth;
  int               width;
  std::vector<Tile> tiles;
};

std::vector<Store> stores;
std::vector<Tile>  loose_tiles;
std::vector<Array> arrays;
bool               resolved = false;

[[noreturn]] void fail(const std::string& message) {
  std::fprintf(stderr, "pen_ram_flip: %s\n", message.c_str());
  std::exit(2);
}

bool is_below(const std::string& path, const std::string& scope) {
  return path.size() > scope.size() && path.compare(0, scope.size(), scope) == 0 &&
         path[scope.size()] == '.';
}

// Tiles and stores register in any order at time zero, so they are matched to
// their arrays by path on first use
void resolve() {
  if (resolved) return;
  resolved = true;

  for (Tile& tile : loose_tiles) {
    Array* owner = nullptr;
    for (Array& array : arrays) {
      if (is_below(tile.path, array.path) &&
          (owner == nullptr || array.path.size() > owner->path.size())) {
        owner = &array;
      }
    }
    if (owner == nullptr) fail("tile without array: " + tile.path);

    tile.store = -1;
    for (size_t i = 0; i < stores.size(); i++) {
      if (is_below(stores[i].path, tile.path)) {
        if (tile.store >= 0) fail("tile with two stores: " + tile.path);
        tile.store = static_cast<int>(i);
      }
    }
    if (tile.store < 0) fail("tile without store: " + tile.path);
    if (stores[tile.store].depth != tile.depth || stores[tile.store].width != tile.width) {
      fail("tile and store disagree in shape: " + tile.path);
    }
    owner->tiles.push_back(tile);
  }
  loose_tiles.clear();

  for (const Array& array : arrays) {
    long long covered = 0;
    for (const Tile& tile : array.tiles) covered += 1LL * tile.depth * tile.width;
    if (covered < 1LL * array.depth * array.width) fail("array not covered: " + array.path);
  }
}

const Array& array_at(int array) {
  resolve();
  if (array < 0 || array >= static_cast<int>(arrays.size())) {
    fail("no array " + std::to_string(array));
  }
  return arrays[array];
}

// Finds the tile and its local word and bit
const Tile& locate(const Array& array, int& word, int& bit) {
  if (word < 0 || word >= array.depth || bit < 0 || bit >= array.width) {
    fail("word " + std::to_string(word) + " bit " + std::to_string(bit) + " outside " +
         array.path);
  }
  for (const Tile& tile : array.tiles) {
    if (word >= tile.row_offset && word < tile.row_offset + tile.depth &&
        bit >= tile.bit_offset && bit < tile.bit_offset + tile.width) {
      word -= tile.row_offset;
      bit -= tile.bit_offset;
      return tile;
    }
  }
  fail("no tile holds the bit in " + array.path);
}

}  // namespace

// ============================================================================
// Registration from the model
// ============================================================================

extern "C" void pen_ram_store_register(const char* path, int depth, int width) {
  stores.push_back({path, svGetScope(), depth, width});
  resolved = false;
}

extern "C" void pen_ram_logical(const char* path, int depth, int width) {
  arrays.push_back({path, depth, width, {}});
  resolved = false;
}

extern "C" void pen_ram_tile(const char* path, int row_offset, int bit_offset, int depth,
                             int width) {
  loose_tiles.push_back({path, row_offset, bit_offset, depth, width, -1});
  resolved = false;
}

// ============================================================================
// Testbench interface
// ============================================================================

int pen_ram_count() {
  resolve();
  return static_cast<int>(arrays.size());
}

const char* pen_ram_name(int array) { return array_at(array).path.c_str(); }

int pen_ram_depth(int array) { return array_at(array).depth; }

int pen_ram_width(int array) { return array_at(array).width; }

int pen_ram_find(const char* text) {
  resolve();
  for (size_t i = 0; i < arrays.size(); i++) {
    if (arrays[i].path.find(text) != std::string::npos) return static_cast<int>(i);
  }
  return -1;
}

void pen_ram_flip(int array, int word, int bit) {
  const Tile& tile     = locate(array_at(array), word, bit);
  svScope     previous = svSetScope(stores[tile.store].scope);
  pen_ram_store_flip(word, bit);
  svSetScope(previous);
}

int pen_ram_peek(int array, int word, int bit) {
  const Tile& tile     = locate(array_at(array), word, bit);
  svScope     previous = svSetScope(stores[tile.store].scope);
  int         value    = pen_ram_store_peek(word, bit);
  svSetScope(previous);
  return value;
}
