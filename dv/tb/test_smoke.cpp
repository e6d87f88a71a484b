#include <cstdio>
#include <string>

#include "atw_regs.h"
#include "harness.h"

namespace {

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

}  // namespace

ATW_TEST(smoke, harness) {
  ApbDriver& apb = harness.apb;
  bool slverr = false;

  // Identifier and reset value
  uint32_t id = apb.read(ATW_REG_ID, &slverr);
  harness.check(!slverr, "PSLVERR on ID read");
  harness.check(id == 0x41545701u, "ID reads " + hex(id));
  uint32_t limit = apb.read(ATW_REG_STALE_LIMIT, &slverr);
  harness.check(!slverr && limit == 0, "STALE_LIMIT after reset reads " + hex(limit));

  // Full and partial writes
  apb.write(ATW_REG_STALE_LIMIT, 0x12345678u, 0xf, &slverr);
  harness.check(!slverr, "PSLVERR on STALE_LIMIT write");
  limit = apb.read(ATW_REG_STALE_LIMIT, &slverr);
  harness.check(!slverr && limit == 0x12345678u, "STALE_LIMIT reads " + hex(limit));

  apb.write(ATW_REG_STALE_LIMIT, 0xaabbccddu, 0x5);
  limit = apb.read(ATW_REG_STALE_LIMIT);
  harness.check(limit == 0x12bb56ddu, "STALE_LIMIT after PSTRB 0101 reads " + hex(limit));

  // Refused accesses change nothing
  apb.write(ATW_REG_ID, 0u, 0xf, &slverr);
  harness.check(slverr, "no PSLVERR on a write to ID");
  id = apb.read(ATW_REG_ID);
  harness.check(id == 0x41545701u, "ID changed by a refused write: " + hex(id));

  const uint32_t unmapped = 0x04c;  // between the error logs and the counters
  apb.read(unmapped, &slverr);
  harness.check(slverr, "no PSLVERR on a read of an unmapped address");

  // Back-to-back accesses without idle cycles
  unsigned first = apb.post(true, ATW_REG_STALE_LIMIT, 0x00000101u);
  unsigned second = apb.post(false, ATW_REG_STALE_LIMIT);
  harness.wait_for([&] { return apb.done(second); }, 100, "back-to-back APB accesses");
  harness.check(!apb.result(first).slverr, "PSLVERR on back-to-back write");
  harness.check(apb.result(second).data == 0x00000101u,
                "back-to-back read returns " + hex(apb.result(second).data));

  // Quiet ports while idle
  harness.step(200);
  harness.check(harness.memory.stats().read_bursts == 0, "AXI read issued while disabled");
  harness.check(harness.memory.stats().write_bursts == 0, "AXI write issued while disabled");
  harness.check(harness.bands().empty(), "band_done while disabled");
}
