#include "address_space.h"

#include <algorithm>

namespace top {

AddressSpace::AddressSpace(TopEnv& env, int context) : env_(env), context_(context) {
  root_ = env_.allocate(kTableBytes);
  env_.tables.clear_table(root_, env_.now());
  env_.add_region(root_, kTableBytes, context_, TopEnv::kPageTable);
}

std::vector<std::pair<uint32_t, uint32_t>> AddressSpace::enable_writes(bool enable) const {
  return {{reg::context(context_, reg::kXlateHi), static_cast<uint32_t>(root_ >> 32) & 0xFF},
          {reg::context(context_, reg::kXlate), (static_cast<uint32_t>(root_) & 0xFFFFF000u) | (enable ? 1u : 0u)}};
}

uint64_t AddressSpace::allocate_pages(uint64_t count) {
  uint64_t first = env_.allocate((count + 1) * kXlatePageBytes);
  return (first + kXlatePageBytes - 1) & kXlatePageMask;
}

uint64_t AddressSpace::level2_for(uint64_t virtual_address) {
  uint64_t key = (virtual_address & kAddressMask) >> 28;
  auto found = level2_.find(key);
  if (found != level2_.end()) return found->second;
  uint64_t table = env_.allocate(kTableBytes);
  env_.tables.clear_table(table, env_.now());
  env_.add_region(table, kTableBytes, context_, TopEnv::kPageTable);
  env_.tables.map_table(root_, virtual_address, table, env_.now());
  level2_[key] = table;
  return table;
}

void AddressSpace::add_page_region(uint64_t virtual_page, uint64_t physical_page) {
  auto kind = kinds_.find(virtual_page);
  if (kind == kinds_.end()) return;
  env_.add_region(physical_page, kXlatePageBytes, context_, kind->second.first, virtual_page, &kind->second.second);
}

void AddressSpace::map(uint64_t virtual_page, uint64_t physical_page) {
  virtual_page &= kXlatePageMask;
  uint64_t table = level2_for(virtual_page);
  env_.tables.map_page(table, virtual_page, physical_page, env_.now());
  pages_[virtual_page] = physical_page & kXlatePageMask;
  add_page_region(virtual_page, physical_page & kXlatePageMask);
}

void AddressSpace::unmap(uint64_t virtual_page) {
  virtual_page &= kXlatePageMask;
  uint64_t table = level2_for(virtual_page);
  env_.tables.write_entry(level2_entry_address(table, virtual_page), 0, env_.now());
  pages_.erase(virtual_page);
}

void AddressSpace::unmap_table(uint64_t virtual_address) {
  level2_for(virtual_address);
  env_.tables.write_entry(level1_entry_address(root_, virtual_address), 0, env_.now());
}

void AddressSpace::map_table(uint64_t virtual_address) {
  env_.tables.map_table(root_, virtual_address, level2_for(virtual_address), env_.now());
}

uint64_t AddressSpace::move(uint64_t virtual_page) {
  virtual_page &= kXlatePageMask;
  uint64_t old_page = pages_.at(virtual_page);
  uint64_t new_page = allocate_pages(1);
  std::vector<uint8_t> contents(kXlatePageBytes);
  env_.memory.read(old_page, contents.size(), contents.data());
  env_.memory.write(new_page, contents.size(), contents.data());
  map(virtual_page, new_page);
  return old_page;
}

uint64_t AddressSpace::physical(uint64_t virtual_address) const {
  return pages_.at(virtual_address & kXlatePageMask) | (virtual_address & (kXlatePageBytes - 1));
}

std::vector<uint64_t> AddressSpace::pages(const Surface& surface) const {
  std::vector<uint64_t> result;
  uint64_t first = surface.descriptor.base & kXlatePageMask;
  uint64_t last = (surface.descriptor.base + surface.data_bytes() - 1) & kXlatePageMask;
  for (uint64_t page = first; page <= last; page += kXlatePageBytes) result.push_back(page);
  return result;
}

void AddressSpace::adopt(Surface* surface, bool scatter, uint64_t virtual_base) {
  Descriptor old = surface->descriptor;
  uint64_t bytes = surface->data_bytes();
  uint64_t offset = old.base & (kXlatePageBytes - 1);
  uint64_t base = virtual_base ? virtual_base : env_.allocate_virtual(bytes + offset) + offset;
  Descriptor layout = old;
  layout.base = base;

  uint64_t first = base & kXlatePageMask;
  uint64_t count = ((base + bytes - 1) & kXlatePageMask) / kXlatePageBytes - first / kXlatePageBytes + 1;
  std::vector<uint64_t> physical_pages;
  if (scatter) {
    for (uint64_t i = 0; i < count; i++) physical_pages.push_back(allocate_pages(1 + env_.below(2)));
    for (uint64_t i = count; i > 1; i--) std::swap(physical_pages[i - 1], physical_pages[env_.below(uint32_t(i))]);
  } else {
    uint64_t run = allocate_pages(count);
    for (uint64_t i = 0; i < count; i++) physical_pages.push_back(run + i * kXlatePageBytes);
  }

  // the old image moves page by page, from as far before its base as the new base is into its page
  std::vector<uint8_t> contents(kXlatePageBytes);
  for (uint64_t i = 0; i < count; i++) {
    env_.memory.read(old.base - (base - first) + i * kXlatePageBytes, contents.size(), contents.data());
    env_.memory.write(physical_pages[i], contents.size(), contents.data());
    uint64_t page = first + i * kXlatePageBytes;
    kinds_[page] = {old.compressed ? TopEnv::kCodedData : TopEnv::kRawData, layout};
    map(page, physical_pages[i]);
  }
  env_.remove_region(old.base);
  surface->descriptor.base = base;
}

void AddressSpace::mirror(const Surface& surface) {
  const Descriptor& layout = surface.descriptor;
  std::vector<uint8_t> contents(kXlatePageBytes);
  for (uint64_t page : pages(surface)) {
    uint64_t copy = allocate_pages(1);
    env_.memory.read(page, contents.size(), contents.data());
    env_.memory.write(copy, contents.size(), contents.data());
    kinds_[page] = {layout.compressed ? TopEnv::kCodedData : TopEnv::kRawData, layout};
    map(page, copy);
  }
}

void AddressSpace::identity(const Surface& surface) {
  for (uint64_t page : pages(surface)) {
    uint64_t table = level2_for(page);
    env_.tables.map_page(table, page, page, env_.now());
    pages_[page] = page;
  }
}

}  // namespace top
