#pragma once

#include <cstdint>
#include <map>
#include <utility>
#include <vector>

#include "top_env.h"

namespace top {

// The page tables of one context in the memory image, and the surfaces moved into its virtual
// space. Tables and pages are allocated from the bench's physical memory, and every page of a
// surface is registered as a region that names its virtual address.
class AddressSpace {
 public:
  AddressSpace(TopEnv& env, int context);

  int context() const { return context_; }
  uint64_t root() const { return root_; }

  // XLATE_HI, then XLATE, which turns translation on or off with this space's table
  std::vector<std::pair<uint32_t, uint32_t>> enable_writes(bool enable = true) const;

  // Moves a surface into the space: its base becomes virtual, at the same offset within a page,
  // and its contents move to pages mapped in order, or scattered over physical memory. The
  // surface's old region is dropped, so a read of its old addresses fails.
  void adopt(Surface* surface, bool scatter, uint64_t virtual_base = 0);
  // A surface whose pages map to themselves, so it reads the same with translation on or off,
  // and one whose pages at their own addresses map to copies. Reads of a page are judged by the
  // one surface it is registered for, so such a surface must not share a page with another.
  void identity(const Surface& surface);
  void mirror(const Surface& surface);

  // level-2 tables are made when a page needs one
  void map(uint64_t virtual_page, uint64_t physical_page);
  void unmap(uint64_t virtual_page);
  void unmap_table(uint64_t virtual_address);
  void map_table(uint64_t virtual_address);
  // a new physical page with the old one's contents; returns the old page
  uint64_t move(uint64_t virtual_page);

  uint64_t physical(uint64_t virtual_address) const;
  bool mapped(uint64_t virtual_page) const { return pages_.count(virtual_page & kXlatePageMask) != 0; }
  std::vector<uint64_t> pages(const Surface& surface) const;

  uint64_t allocate_pages(uint64_t count);

 private:
  uint64_t level2_for(uint64_t virtual_address);
  void add_page_region(uint64_t virtual_page, uint64_t physical_page);

  TopEnv& env_;
  int context_;
  uint64_t root_ = 0;
  std::map<uint64_t, uint64_t> level2_;
  std::map<uint64_t, uint64_t> pages_;
  // region kind and layout of the surface pages, by virtual page
  std::map<uint64_t, std::pair<TopEnv::RegionKind, Descriptor>> kinds_;
};

}  // namespace top
