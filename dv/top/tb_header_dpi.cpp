#include <condition_variable>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <mutex>
#include <string>
#include <thread>

#include "../../include/lmj_regs.h"
#include "svdpi.h"

extern "C" {
void tb_check(svBit condition, const char *what);
unsigned tb_mem_word(int memory, unsigned address);
int tb_consume(unsigned desc_base, unsigned desc_count, unsigned desc_index, unsigned dring_base,
               unsigned dring_size, int expect_error);
}

namespace {

constexpr int kMassMemory = 1;

// requests of the software to the testbench, as in tb_tests_header.svh
enum Request : int { kRead = 0, kWrite = 1, kWaitIrq = 2, kWait = 3, kSensorStart = 4, kDone = 5 };

// memory map of the software
constexpr uint32_t kCoefBase = 0x10000000u;
constexpr uint32_t kStreamBase = 0x20000000u;
constexpr uint32_t kSlotBytes = LMJ_SLOT_BYTES_LOSSLESS_MIN;
constexpr uint32_t kDataRingBase = 0x48000000u;
constexpr uint32_t kDataRingBytes = 0x00080000u;
constexpr uint32_t kDescRingBase = 0x58000000u;
constexpr uint32_t kDescriptors = 16;

constexpr uint32_t kStripeLines = 32;
constexpr uint32_t kPixels = 512;

struct Job {
  uint32_t bands = 16;
  uint32_t stripes = 1;
  uint32_t mode = LMJ_MODE_LOSSLESS;
  uint32_t quality = 0;
  uint32_t cap = 0;
  uint32_t id = 0;
  uint32_t timeout = 0;
};

// The software runs on a thread of its own, and exactly one side runs at a time. Verilator
// cannot wait inside a task exported to C, so the testbench serves each request in SystemVerilog
// and hands the result back.
struct Bus {
  std::mutex mutex;
  std::condition_variable turn;
  bool software_turn = false;
  int request = kDone;
  uint32_t address = 0;
  uint32_t data = 0;
  uint32_t result = 0;
  bool error = false;
  std::thread *software = nullptr;
};

// never freed, because a test that ends on its watchdog leaves the software waiting
Bus *bus = new Bus;

Job job;
uint64_t bursts_checked = 0;
uint64_t bursts_outside = 0;

void check(bool condition, const std::string &what) { tb_check(condition, ("header_job: " + what).c_str()); }

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

uint32_t transact(int request, uint32_t address, uint32_t data, bool *error) {
  std::unique_lock<std::mutex> lock(bus->mutex);
  bus->request = request;
  bus->address = address;
  bus->data = data;
  bus->software_turn = false;
  bus->turn.notify_all();
  if (request == kDone) return 0;
  bus->turn.wait(lock, [] { return bus->software_turn; });
  if (error) *error = bus->error;
  return bus->result;
}

// register access
uint32_t reg_read(uint32_t offset) {
  bool error = false;
  const uint32_t value = transact(kRead, offset, 0, &error);
  check(!error, "read of " + hex(offset) + " answered with PSLVERR");
  return value;
}

void reg_write(uint32_t offset, uint32_t value) {
  bool error = false;
  transact(kWrite, offset, value, &error);
  check(!error, "write to " + hex(offset) + " answered with PSLVERR");
}

bool wait_irq(uint32_t clocks) { return transact(kWaitIrq, 0, clocks, nullptr) != 0; }

void wait_clocks(uint32_t clocks) { transact(kWait, 0, clocks, nullptr); }

// mass memory, as the processor sees it
uint8_t mass_byte(uint32_t address) {
  return uint8_t(tb_mem_word(kMassMemory, address & ~3u) >> (8 * (address & 3u)));
}

void ring_read(uint32_t offset, uint8_t *bytes, uint32_t count) {
  for (uint32_t i = 0; i < count; i++) bytes[i] = mass_byte(kDataRingBase + ((offset + i) & (kDataRingBytes - 1)));
}

uint32_t get16(const uint8_t *b) { return b[0] | (b[1] << 8); }
uint32_t get32(const uint8_t *b) { return b[0] | (b[1] << 8) | (b[2] << 16) | (uint32_t(b[3]) << 24); }

uint32_t crc32(const uint8_t *bytes, uint32_t count) {
  uint32_t crc = 0xFFFFFFFFu;
  for (uint32_t i = 0; i < count; i++) {
    crc ^= bytes[i];
    for (int bit = 0; bit < 8; bit++) crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
  }
  return ~crc;
}

struct Consumer {
  uint16_t cons = 0;
  uint32_t ring_rd = 0;
  uint32_t stripe = 0;
  uint32_t cube = 0;
  uint32_t packets = 0;
  bool failed = false;
};

// one descriptor and its packet, checked as software reads them, then against the model
void take_descriptor(Consumer &c) {
  uint8_t raw[LMJ_DESCRIPTOR_BYTES];
  const uint32_t slot = c.cons & (kDescriptors - 1);
  for (uint32_t i = 0; i < LMJ_DESCRIPTOR_BYTES; i++) raw[i] = mass_byte(kDescRingBase + slot * LMJ_DESCRIPTOR_BYTES + i);
  lmj_descriptor d;
  static_assert(sizeof d == LMJ_DESCRIPTOR_BYTES, "descriptor layout");
  std::memcpy(&d, raw, sizeof d);

  const uint32_t stripe = d.stripe_low | (uint32_t(d.stripe_high) << 8);
  const std::string id = "descriptor " + std::to_string(c.cons) + " (stripe " + std::to_string(stripe) + " cube " +
                         std::to_string(d.cube) + ")";
  const bool stripe_end = c.cube == job.bands - 1;
  const bool job_end = stripe_end && c.stripe == job.stripes - 1;
  uint32_t want_flags = 0;
  if (stripe_end) want_flags |= LMJ_DESC_FLAG_STRIPE_END;
  if (job_end) want_flags |= LMJ_DESC_FLAG_JOB_END;
  check(d.start == c.ring_rd, id + ": starts at " + hex(d.start) + ", DRING_RD is " + hex(c.ring_rd));
  check(d.job == job.id && stripe == c.stripe && d.cube == c.cube,
        id + ": job " + std::to_string(d.job) + ", expected job " + std::to_string(job.id) + " stripe " +
            std::to_string(c.stripe) + " cube " + std::to_string(c.cube));
  check(d.flags == want_flags, id + ": flags " + hex(d.flags) + ", expected " + hex(want_flags));
  check(d.reserved[0] == 0 && d.reserved[1] == 0 && d.reserved[2] == 0, id + ": reserved bytes set");
  const bool sane = d.length >= LMJ_PACKET_OVERHEAD_BYTES && d.length % 16 == 0 && d.length <= kSlotBytes;
  check(sane, id + ": packet length " + std::to_string(d.length));
  if (!sane) {
    c.failed = true;
    return;
  }

  // header and trailer
  std::string packet(d.length, '\0');
  uint8_t *p = reinterpret_cast<uint8_t *>(&packet[0]);
  ring_read(d.start, p, d.length);
  const uint8_t *trailer = p + d.length - LMJ_PACKET_TRAILER_BYTES;
  const uint32_t payload = get32(p + LMJ_HEADER_PAYLOAD_LENGTH);
  const uint32_t mode_byte = p[LMJ_HEADER_MODE];
  const uint32_t want_mode = (job.mode << LMJ_MODE_SHIFT) & LMJ_MODE_MASK;
  check(get32(p) == LMJ_PACKET_MAGIC, id + ": magic " + hex(get32(p)));
  check(get32(p + LMJ_HEADER_ENGINE_ID) == LMJ_ID_VALUE, id + ": engine ID " + hex(get32(p + LMJ_HEADER_ENGINE_ID)));
  check(p[LMJ_HEADER_JOB] == job.id && get16(p + LMJ_HEADER_STRIPE) == stripe && p[LMJ_HEADER_CUBE] == d.cube,
        id + ": header names job " + std::to_string(p[LMJ_HEADER_JOB]) + " stripe " +
            std::to_string(get16(p + LMJ_HEADER_STRIPE)) + " cube " + std::to_string(p[LMJ_HEADER_CUBE]));
  check(mode_byte == want_mode, id + ": header mode byte " + hex(mode_byte));
  check((p[LMJ_HEADER_PRIORITY] & ~LMJ_PRIORITY_MAX) == 0,
        id + ": header priority byte " + hex(p[LMJ_HEADER_PRIORITY]) + " has bits 7:2 set");
  check(get16(p + LMJ_HEADER_BANDS) == job.bands, id + ": header bands " + std::to_string(get16(p + LMJ_HEADER_BANDS)));
  check(p[LMJ_HEADER_PASSES] > 0 && p[LMJ_HEADER_TOP_PLANES] > 0, id + ": no pass coded");
  check(LMJ_PACKET_OVERHEAD_BYTES + ((payload + 15) & ~15u) == d.length,
        id + ": payload " + std::to_string(payload) + " in a packet of " + std::to_string(d.length));
  check(get32(p + LMJ_HEADER_STREAM_LENGTH) == payload, id + ": a lossless payload shorter than its stream");
  check(p[LMJ_HEADER_FLAGS] == 0, id + ": header flags " + hex(p[LMJ_HEADER_FLAGS]));
  check(trailer[LMJ_TRAILER_FLAGS] == 0, id + ": trailer flags " + hex(trailer[LMJ_TRAILER_FLAGS]));
  check(get32(trailer + LMJ_TRAILER_PAYLOAD_LENGTH) == payload, id + ": trailer payload length");
  check(crc32(p, d.length - 4) == get32(trailer + LMJ_TRAILER_CRC), id + ": CRC");

  // the testbench's own checks against the model
  const int length = tb_consume(kDescRingBase, kDescriptors, c.cons, kDataRingBase, kDataRingBytes, 0);
  check(length == int(d.length), id + ": the testbench consumer took " + std::to_string(length) + " bytes");

  c.ring_rd += d.length;
  c.cons++;
  c.packets++;
  c.cube++;
  if (c.cube == job.bands) {
    c.cube = 0;
    c.stripe++;
  }
}

struct Statistics {
  uint32_t packets;
  uint32_t stripes;
  uint32_t dropped;
  uint32_t samples;
  uint32_t bytes;
  uint32_t bus_errors;
  uint32_t ecc_uncorrected;
};

Statistics read_statistics() {
  Statistics s;
  s.packets = reg_read(LMJ_STAT_PACKETS);
  s.stripes = reg_read(LMJ_STAT_STRIPES);
  s.dropped = reg_read(LMJ_STAT_DROPPED);
  s.samples = reg_read(LMJ_STAT_SAMPLES);
  s.bytes = reg_read(LMJ_STAT_BYTES);
  s.bus_errors = reg_read(LMJ_STAT_BUS_ERRORS);
  s.ecc_uncorrected = reg_read(LMJ_STAT_ECC_UNCORRECTED);
  return s;
}

void software() {
  check(reg_read(LMJ_ID) == LMJ_ID_VALUE, "ID");
  check(reg_read(LMJ_VERSION) == LMJ_VERSION_VALUE, "VERSION");
  check((reg_read(LMJ_STATUS) & LMJ_STATUS_ENGINE_IDLE) != 0, "engine not idle after reset");

  // buffers, rings and interrupt, once after reset
  reg_write(LMJ_COEF_BASE, kCoefBase);
  reg_write(LMJ_STREAM_BASE, kStreamBase);
  reg_write(LMJ_DRING_BASE, kDataRingBase);
  reg_write(LMJ_DRING_SIZE, kDataRingBytes);
  reg_write(LMJ_DESC_BASE, kDescRingBase);
  reg_write(LMJ_DESC_COUNT, kDescriptors);
  reg_write(LMJ_IRQ_ENABLE, LMJ_IRQ_ALL);
  Consumer c;
  c.cons = uint16_t(reg_read(LMJ_DESC_CONS) & LMJ_DESC_INDEX_MASK);
  c.ring_rd = reg_read(LMJ_DRING_RD);
  check(c.cons == 0 && c.ring_rd == 0, "rings not empty after reset");
  check((reg_read(LMJ_DESC_PROD) & LMJ_DESC_INDEX_MASK) == 0 && reg_read(LMJ_DRING_WR) == 0,
        "engine pointers not at 0 after reset");

  // job registers
  reg_write(LMJ_JOB_BANDS, job.bands);
  reg_write(LMJ_JOB_MODE, LMJ_JOB_MODE_VALUE(job.mode, LMJ_FILTER_53, job.quality, job.cap));
  reg_write(LMJ_JOB_STRIPES, job.stripes);
  reg_write(LMJ_JOB_BUDGET, 0);
  reg_write(LMJ_JOB_ID, job.id);
  reg_write(LMJ_SLOT_BYTES, kSlotBytes);
  const Statistics before = read_statistics();

  // START, written again while it is refused
  bool accepted = false;
  for (int tries = 0; tries < 10 && !accepted; tries++) {
    reg_write(LMJ_CTRL, LMJ_CTRL_START);
    accepted = (reg_read(LMJ_STATUS) & LMJ_STATUS_START_REFUSED) == 0;
    if (!accepted) {
      std::printf("header_job: START refused, error log %s\n", hex(reg_read(LMJ_ERROR_LOG)).c_str());
      wait_clocks(500);
    }
  }
  check(accepted, "START refused on an idle engine");
  if (!accepted) return;
  transact(kSensorStart, 0, 0, nullptr);

  // descriptors, taken on each interrupt
  const uint32_t expected = job.stripes * job.bands;
  const uint32_t errors = LMJ_IRQ_JOB_ERROR | LMJ_IRQ_STRIPE_DROPPED | LMJ_IRQ_ECC_UNCORRECTABLE | LMJ_IRQ_START_REFUSED;
  bool done = false;
  bool took = false;
  uint32_t interrupts = 0;
  uint32_t stale = 0;
  while (!done && !c.failed) {
    if (!wait_irq(job.timeout)) {
      check(false, "no interrupt for " + std::to_string(job.timeout) + " clocks after " +
                       std::to_string(c.packets) + " packets");
      return;
    }
    interrupts++;
    const uint32_t pending = reg_read(LMJ_IRQ_STATUS);
    reg_write(LMJ_IRQ_STATUS, pending);
    check((pending & errors) == 0, "IRQ_STATUS " + hex(pending) + ", error log " + hex(reg_read(LMJ_ERROR_LOG)));
    check(pending != 0, "interrupt with IRQ_STATUS clear");
    if (pending & errors) return;
    const uint16_t produced = uint16_t(reg_read(LMJ_DESC_PROD) & LMJ_DESC_INDEX_MASK);
    const uint16_t taken = c.cons;
    while (c.cons != produced && !c.failed && c.packets < expected) take_descriptor(c);
    check(c.cons == produced, "DESC_PROD " + std::to_string(produced) + " past the job's packets");
    if (c.cons != taken) {
      reg_write(LMJ_DRING_RD, c.ring_rd);
      reg_write(LMJ_DESC_CONS, c.cons);
    }
    if (pending & LMJ_IRQ_JOB_DONE) done = true;

    // A descriptor published between the clear and the read of DESC_PROD sets bit 0 again, so
    // an interrupt with nothing new can follow a round that took descriptors, never another one.
    if (c.cons == taken && !done && !took) stale++;
    took = c.cons != taken;
  }
  check(stale == 0, std::to_string(stale) + " interrupts with nothing new, IRQ_STATUS not cleared");
  std::printf("header_job: %u packets on %u interrupts, %u bytes\n", c.packets, interrupts, c.ring_rd);
  check(c.packets == expected, std::to_string(c.packets) + " packets at job done, expected " + std::to_string(expected));

  // end of the job
  uint32_t status = 0;
  for (int polls = 0; polls < 100; polls++) {
    status = reg_read(LMJ_STATUS);
    if ((status & LMJ_STATUS_ENGINE_IDLE) && !(status & LMJ_STATUS_JOB_ACTIVE)) break;
    wait_clocks(200);
  }
  check((status & LMJ_STATUS_ENGINE_IDLE) && !(status & (LMJ_STATUS_JOB_ACTIVE | LMJ_STATUS_JOB_ERROR)),
        "STATUS " + hex(status) + " after the job");
  check((reg_read(LMJ_DESC_PROD) & LMJ_DESC_INDEX_MASK) == c.cons, "DESC_PROD moved after job done");
  check(reg_read(LMJ_DRING_WR) == c.ring_rd, "DRING_WR differs from the bytes taken");
  check(reg_read(LMJ_DRING_RD) == c.ring_rd && (reg_read(LMJ_DESC_CONS) & LMJ_DESC_INDEX_MASK) == c.cons,
        "DRING_RD or DESC_CONS reads back another value");
  check(LMJ_LOG_REASON(reg_read(LMJ_ERROR_LOG)) == 0, "an event in the error log");

  const Statistics after = read_statistics();
  check(after.packets - before.packets == expected, "STAT_PACKETS");
  check(after.stripes - before.stripes == job.stripes, "STAT_STRIPES");
  check(after.dropped == before.dropped, "STAT_DROPPED");
  check(after.samples - before.samples == job.stripes * kStripeLines * job.bands * kPixels, "STAT_SAMPLES");
  check(after.bytes - before.bytes == c.ring_rd, "STAT_BYTES");
  check(after.bus_errors == before.bus_errors && after.ecc_uncorrected == before.ecc_uncorrected,
        "bus or memory errors counted");

  // nothing left pending, and the line low
  reg_write(LMJ_IRQ_STATUS, reg_read(LMJ_IRQ_STATUS));
  check(reg_read(LMJ_IRQ_STATUS) == 0, "IRQ_STATUS not cleared");
  check(!wait_irq(0), "irq_o high with IRQ_STATUS clear");
}

void software_thread() {
  {
    std::unique_lock<std::mutex> lock(bus->mutex);
    bus->turn.wait(lock, [] { return bus->software_turn; });
  }
  software();
  transact(kDone, 0, 0, nullptr);
}

}  // namespace

extern "C" {

void tb_header_begin(int bands, int stripes, int mode, int quality, int cap, int job_id, int timeout) {
  job.bands = uint32_t(bands);
  job.stripes = uint32_t(stripes);
  job.mode = uint32_t(mode);
  job.quality = uint32_t(quality);
  job.cap = uint32_t(cap);
  job.id = uint32_t(job_id);
  job.timeout = uint32_t(timeout);
  bus->software_turn = false;
  bus->software = new std::thread(software_thread);
}

// hand the result of the last request to the software, run it to its next request
int tb_header_step(unsigned result, svBit error, unsigned *address, unsigned *data) {
  std::unique_lock<std::mutex> lock(bus->mutex);
  bus->result = result;
  bus->error = error != 0;
  bus->software_turn = true;
  bus->turn.notify_all();
  bus->turn.wait(lock, [] { return !bus->software_turn; });
  *address = bus->address;
  *data = bus->data;
  const int request = bus->request;
  lock.unlock();
  if (request == kDone) {
    bus->software->join();
    delete bus->software;
    bus->software = nullptr;
  }
  return request;
}

// every LPDDR burst inside the three stripe buffers or the 512 stream slots
void tb_header_burst(unsigned address, unsigned bytes) {
  const uint64_t first = address;
  const uint64_t end = first + bytes;
  const bool coef = first >= kCoefBase && end <= kCoefBase + uint64_t(LMJ_COEF_BUFFERS) * LMJ_COEF_BUFFER_BYTES;
  const bool stream = first >= kStreamBase && end <= kStreamBase + uint64_t(LMJ_STREAM_SLOTS) * kSlotBytes;
  bursts_checked++;
  if (coef || stream) return;
  if (bursts_outside++ < 5) std::printf("header_job: LPDDR burst at %s outside the layout\n", hex(address).c_str());
}

void tb_header_end() {
  check(bursts_checked > 0 && bursts_outside == 0,
        std::to_string(bursts_outside) + " of " + std::to_string(bursts_checked) + " LPDDR bursts outside the layout");
}

}  // extern "C"
