// Host mailbox between the host program's thread and the poller.
//
// Verilator cannot suspend C code inside an exported task, so the host program runs in its
// own POSIX thread. Each driver access posts a request here and blocks on a condition
// variable; the poller (the SystemVerilog host agent, every SoC clock cycle) takes it, runs
// the AXI transaction and completes it, which wakes the thread. Simulation time advances
// only on the poller's side.
//
// The two threads hand over strictly: nj_host_start and nj_host_complete return only once
// the host thread has posted its next request (or returned), so the host program never runs
// beside the simulation. Its next request is thus found at the first poll after the
// completion whatever the thread scheduling, and a run is repeatable for a build and seed;
// the host's model reads (ref_read) and output lines also stay in simulation order.
#include "nj_host_harness.h"

#include <dlfcn.h>
#include <pthread.h>
#include <time.h>

#include <cerrno>
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "nj_host_env.h"

namespace {

struct Mailbox {
  pthread_mutex_t mu = PTHREAD_MUTEX_INITIALIZER;
  pthread_cond_t cv_req = PTHREAD_COND_INITIALIZER;
  pthread_cond_t cv_rsp = PTHREAD_COND_INITIALIZER;
  bool req_valid = false;  // posted, not yet taken by the poller
  bool host_running = false;  // host thread between a completion (or its start) and its post
  bool req_taken = false;  // taken, not yet completed
  bool rsp_valid = false;
  int kind = 0;
  uint32_t addr = 0;
  int size = 0;
  uint64_t wdata = 0;
  uint64_t rdata = 0;
  unsigned resp = 0;
};

Mailbox g_mb;
// Wall-clock bound on the host program's computation between two requests; past it the poller
// runs on (the test fails, and the simulation's watchdog ends a hung host program).
constexpr int kHostStallS = 300;
pthread_t g_thread;
bool g_started = false;
std::vector<uint8_t> g_image;
std::string g_test_dir;
std::string g_fail;
nj_host_env_t g_env;
int (*g_ref_read)(uint32_t, unsigned, uint64_t *) = nullptr;
int (*g_entry)(const nj_host_env_t *) = nullptr;

uint64_t host_access(int kind, uint32_t addr, unsigned size, uint64_t wdata, unsigned *resp) {
  pthread_mutex_lock(&g_mb.mu);
  g_mb.kind = kind;
  g_mb.addr = addr;
  g_mb.size = static_cast<int>(size);
  g_mb.wdata = wdata;
  g_mb.rsp_valid = false;
  g_mb.req_valid = true;
  g_mb.host_running = false;
  pthread_cond_signal(&g_mb.cv_req);
  while (!g_mb.rsp_valid) pthread_cond_wait(&g_mb.cv_rsp, &g_mb.mu);
  g_mb.rsp_valid = false;
  const uint64_t r = g_mb.rdata;
  if (resp) *resp = g_mb.resp;
  pthread_mutex_unlock(&g_mb.mu);
  return r;
}

int ref_read(uint32_t addr, unsigned size, uint64_t *data) {
  if (!g_ref_read) return -1;
  return g_ref_read(addr, size, data);
}

void perf(const char *name, double value, const char *unit) {
  const char *sep = (unit && unit[0]) ? " " : "";
  if (value == static_cast<double>(static_cast<long long>(value))) {
    std::printf("PERF %s = %lld%s%s\n", name, static_cast<long long>(value), sep, unit);
  } else {
    std::printf("PERF %s = %.4f%s%s\n", name, value, sep, unit);
  }
  std::fflush(stdout);
}

void fail(const char *reason) {
  pthread_mutex_lock(&g_mb.mu);
  if (!g_fail.empty()) g_fail += "; ";
  g_fail += reason;
  pthread_mutex_unlock(&g_mb.mu);
  std::printf("HOST: failure: %s\n", reason);
  std::fflush(stdout);
}

// With the mutex held: waits until the host thread has posted its next request or returned.
void wait_for_host() {
  timespec limit;
  clock_gettime(CLOCK_REALTIME, &limit);
  limit.tv_sec += kHostStallS;
  while (g_mb.host_running && !g_mb.req_valid) {
    if (pthread_cond_timedwait(&g_mb.cv_req, &g_mb.mu, &limit) == ETIMEDOUT) {
      if (!g_fail.empty()) g_fail += "; ";
      g_fail += "the host program made no request within " + std::to_string(kHostStallS) +
                " s of wall-clock time";
      std::printf("HOST: failure: no request within %d s of wall-clock time\n", kHostStallS);
      std::fflush(stdout);
      g_mb.host_running = false;
    }
  }
}

void *thread_main(void *) {
  const int rc = g_entry(&g_env);
  unsigned resp = 0;
  host_access(NJ_HOST_DONE, 0, 0, static_cast<uint64_t>(static_cast<int64_t>(rc)), &resp);
  return nullptr;
}

}  // namespace

extern "C" {

void nj_host_set_ref_read(int (*fn)(uint32_t, unsigned, uint64_t *)) { g_ref_read = fn; }

int nj_host_start(const char *so_path, const char *image_path, const char *test_dir,
                  unsigned cfg_sel, uint32_t cluster_base) {
  FILE *f = std::fopen(image_path, "rb");
  if (!f) {
    std::printf("HOST: cannot open image %s\n", image_path);
    return -1;
  }
  std::fseek(f, 0, SEEK_END);
  const long n = std::ftell(f);
  std::fseek(f, 0, SEEK_SET);
  g_image.resize(static_cast<size_t>(n));
  if (n > 0 && std::fread(g_image.data(), 1, static_cast<size_t>(n), f) != static_cast<size_t>(n)) {
    std::fclose(f);
    return -1;
  }
  std::fclose(f);
  void *h = dlopen(so_path, RTLD_NOW | RTLD_LOCAL);
  if (!h) {
    std::printf("HOST: dlopen %s: %s\n", so_path, dlerror());
    return -1;
  }
  g_entry = reinterpret_cast<int (*)(const nj_host_env_t *)>(dlsym(h, "nj_host_entry"));
  if (!g_entry) {
    std::printf("HOST: %s has no nj_host_entry\n", so_path);
    return -1;
  }
  g_test_dir = test_dir ? test_dir : ".";
  std::memset(&g_env, 0, sizeof(g_env));
  g_env.cfg_sel = cfg_sel;
  g_env.cluster_base = cluster_base;
  g_env.image = g_image.data();
  g_env.image_len = static_cast<uint32_t>(g_image.size());
  g_env.test_dir = g_test_dir.c_str();
  g_env.access = host_access;
  g_env.ref_read = ref_read;
  g_env.perf = perf;
  g_env.fail = fail;
  pthread_mutex_lock(&g_mb.mu);
  g_mb.host_running = true;
  if (pthread_create(&g_thread, nullptr, thread_main, nullptr) != 0) {
    g_mb.host_running = false;
    pthread_mutex_unlock(&g_mb.mu);
    return -1;
  }
  g_started = true;
  wait_for_host();
  pthread_mutex_unlock(&g_mb.mu);
  return 0;
}

int nj_host_poll(int *kind, uint32_t *addr, int *size, uint64_t *wdata) {
  pthread_mutex_lock(&g_mb.mu);
  const bool v = g_mb.req_valid;
  if (v) {
    g_mb.req_valid = false;
    g_mb.req_taken = true;
    *kind = g_mb.kind;
    *addr = g_mb.addr;
    *size = g_mb.size;
    *wdata = g_mb.wdata;
  }
  pthread_mutex_unlock(&g_mb.mu);
  return v ? 1 : 0;
}

int nj_host_poll_wait(int *kind, uint32_t *addr, int *size, uint64_t *wdata) {
  pthread_mutex_lock(&g_mb.mu);
  while (!g_mb.req_valid) pthread_cond_wait(&g_mb.cv_req, &g_mb.mu);
  g_mb.req_valid = false;
  g_mb.req_taken = true;
  *kind = g_mb.kind;
  *addr = g_mb.addr;
  *size = g_mb.size;
  *wdata = g_mb.wdata;
  pthread_mutex_unlock(&g_mb.mu);
  return 1;
}

void nj_host_complete(uint64_t rdata, int resp) {
  pthread_mutex_lock(&g_mb.mu);
  g_mb.req_taken = false;
  g_mb.rdata = rdata;
  g_mb.resp = static_cast<unsigned>(resp);
  g_mb.rsp_valid = true;
  // The completion of NJ_HOST_DONE is the host thread's last; any other is followed by a
  // request, which the poller's next poll must find.
  g_mb.host_running = g_mb.kind != NJ_HOST_DONE;
  pthread_cond_signal(&g_mb.cv_rsp);
  wait_for_host();
  pthread_mutex_unlock(&g_mb.mu);
}

// Beat i (64 bits, little endian) of the pending NJ_HOST_WRITE_BURST or NJ_HOST_WRITE_W_OWED
// request: wdata holds the host program's buffer address, valid while the host thread waits
// for completion; size holds the beats (bits 8:0).
uint64_t nj_host_burst_word(int i) {
  pthread_mutex_lock(&g_mb.mu);
  const uint8_t *p = reinterpret_cast<const uint8_t *>(static_cast<uintptr_t>(g_mb.wdata));
  uint64_t v = 0;
  const bool burst = g_mb.kind == NJ_HOST_WRITE_BURST || g_mb.kind == NJ_HOST_WRITE_W_OWED;
  if (g_mb.req_taken && burst && i >= 0 && i < (g_mb.size & 0x1ff)) {
    for (unsigned k = 0; k < 8; k++) v |= static_cast<uint64_t>(p[8 * i + k]) << (8 * k);
  }
  pthread_mutex_unlock(&g_mb.mu);
  return v;
}

// Word i of the pending ndmreset request's block (NJ_HOST_READ_BURST_NDM,
// NJ_HOST_READ_HOLD_NDM, NJ_HOST_WRITE_RUN_NDM; NJ_NDM_WORDS 64-bit words at wdata), read and
// written by the agent while the host thread waits for completion; 0 and no store outside
// such a request.
static uint64_t *ndm_block(int i) {
  const bool ndm = g_mb.kind == NJ_HOST_READ_BURST_NDM || g_mb.kind == NJ_HOST_READ_HOLD_NDM ||
                   g_mb.kind == NJ_HOST_WRITE_RUN_NDM;
  if (!g_mb.req_taken || !ndm || i < 0 || i >= static_cast<int>(NJ_NDM_WORDS)) return nullptr;
  return reinterpret_cast<uint64_t *>(static_cast<uintptr_t>(g_mb.wdata)) + i;
}

uint64_t nj_host_blk_word(int i) {
  pthread_mutex_lock(&g_mb.mu);
  const uint64_t *w = ndm_block(i);
  const uint64_t v = w ? *w : 0;
  pthread_mutex_unlock(&g_mb.mu);
  return v;
}

void nj_host_blk_store(int i, uint64_t v) {
  pthread_mutex_lock(&g_mb.mu);
  uint64_t *w = ndm_block(i);
  if (w) *w = v;
  pthread_mutex_unlock(&g_mb.mu);
}

const char *nj_host_fail_reason(void) { return g_fail.empty() ? nullptr : g_fail.c_str(); }

void nj_host_join(void) {
  if (g_started) pthread_join(g_thread, nullptr);
  g_started = false;
}

}  // extern "C"

extern "C" const char *nj_host_fail_reason_sv(void) { return g_fail.c_str(); }
