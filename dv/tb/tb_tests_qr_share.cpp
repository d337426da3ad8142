// Shares of the QR engine, and the slot share of a context eligible in bursts
#include <algorithm>
#include <climits>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "tb_latency.h"
#include "tb_reads.h"
#include "tb_tests.h"

namespace tb {

namespace {

using jmd::Mode;

// Largest Nr and Nt of the build, so each one-vector block is a long QR job
// against a single vector slot
Mode qr_mode(const Harness &h) { return make_mode(h.build.nr_max, h.build.nt_max, 0, 4); }

// Blocks each context keeps expected: the ring of 4 plus some queued behind it
constexpr int kKept = 8;

void setup_qr_context(Harness &h, int ctx, int weight) {
  CtxSetup s = setup_of(qr_mode(h));
  s.weight = weight;
  s.ring_log2 = 2;
  s.axi_limit = 4;
  h.dec.window[ctx] = 4096;
  h.setup(ctx, s);
}

// One-vector blocks posted as the ring has room, samples sent as credits allow
std::shared_ptr<bool> keep_feeding(Harness &h, int contexts) {
  auto feeding = std::make_shared<bool>(true);
  h.env.every_cycle([&h, contexts, feeding] {
    if (!*feeding) return;
    for (int c = 0; c < contexts; c++)
      while (h.sb.pending(c) < size_t(kKept)) h.send(c, 1, random_channel(h, 5, 20));
  });
  return feeding;
}

// Time of one QR job, measured on lone blocks of the context before the others
// start: from the last beat of the block's channel read to the first STAT_QR
// read that counts the job, polled back to back without jitter. This is the
// job itself plus a few cycles of hand-over and polling.
struct JobTime {
  long shortest = LONG_MAX;
  long longest = 0;
};

JobTime lone_job_time(Harness &h, int ctx) {
  JobTime t;
  long read_done = -1;
  h.memory.on_read_done = [&](int c, uint64_t addr, uint64_t, long cycle) {
    if (c == ctx && addr >= kChannelWindow) read_done = cycle;
  };
  const double straddle = h.est.straddle_p;
  const bool jitter = h.regs.jitter;
  h.est.straddle_p = 0;
  h.regs.jitter = false;
  for (int k = 0; k < 3; k++) {
    const uint32_t before = read_ctx(h, ctx, reg::kStatQr);
    read_done = -1;
    h.send(ctx, 1, random_channel(h, 5, 20));
    h.env.wait_until([&] { return read_done >= 0; }, 20000, "the channel read of a lone block");
    while (read_ctx(h, ctx, reg::kStatQr) == before)
      if (h.env.cycle() - read_done > 5000) h.env.fail("a lone QR job did not complete within 5,000 cycles");
    const long cycles = h.env.cycle() - read_done;
    t.shortest = std::min(t.shortest, cycles);
    t.longest = std::max(t.longest, cycles);
    h.wait_done(20000, "the lone block to leave");
  }
  h.regs.jitter = jitter;
  h.est.straddle_p = straddle;
  h.memory.on_read_done = nullptr;
  return t;
}

// The QR cycles of one job: the lone job time, or the window's cycles per job
// when that is smaller. Both are at least the job's length, the second to
// within a job at the edges of the window, and it equals that length while the
// engine runs jobs back to back.
double job_cycles(long window, long jobs, const JobTime &job) {
  return std::min(double(job.longest), double(window) / double(std::max(jobs, 1L)));
}

// Every context keeps jobs ready, so the engine must be busy for about 90% of
// the window at least
void expect_engine_busy(Harness &h, long window, long jobs, const JobTime &job) {
  expect_stat(h, double(jobs) * double(job.longest) >= 0.9 * double(window),
              "the QR engine busy for 90% of the window, at the lone job time a job");
}

// STAT_QR of every context, each with the cycle its read returned
struct QrCounts {
  std::vector<long> cycle;
  std::vector<uint32_t> jobs;
};

QrCounts read_qr(Harness &h, int contexts) {
  QrCounts q;
  for (int c = 0; c < contexts; c++) {
    q.jobs.push_back(read_ctx(h, c, reg::kStatQr));
    q.cycle.push_back(h.env.cycle());
  }
  return q;
}

uint32_t rate_word(int committed, int ceiling) { return uint32_t(committed) | uint32_t(ceiling) << 16; }

// ---------------------------------------------------------------------------
// Four contexts of one-vector blocks, context 0 at weight 16 and the others at
// 1. The weights owe context 0 16/19 of the QR cycles, but its next channel
// block is fetched only once the engine has read the last one, so it can take
// at most every other job. It must get at least 40% of the jobs in a window.

void test_qr_weight(Harness &h) {
  h.start();
  const int contexts = 4;
  const std::vector<int> weights = {16, 1, 1, 1};
  const Mode m = qr_mode(h);
  h.memory.latency_min = 2;
  h.memory.latency_max = 30;
  setup_qr_context(h, 0, weights[0]);
  const JobTime job = lone_job_time(h, 0);
  for (int c = 1; c < contexts; c++) setup_qr_context(h, c, weights[c]);

  auto feeding = keep_feeding(h, contexts);
  const long start = h.env.cycle();
  h.env.run(5000);
  const QrCounts first = read_qr(h, contexts);
  h.env.run(first.cycle[0] + kShareWindow - h.env.cycle());
  const QrCounts last = read_qr(h, contexts);
  *feeding = false;
  std::vector<int> ctxs;
  for (int c = 0; c < contexts; c++) ctxs.push_back(c);
  h.finish_clean(ctxs);

  // Every job has the same mode and so the same length, and the job share is
  // also the share of the QR cycles.
  std::vector<long> jobs(contexts);
  long total = 0;
  for (int c = 0; c < contexts; c++) {
    jobs[c] = long(uint32_t(last.jobs[c] - first.jobs[c]));
    total += jobs[c];
  }
  const long window = last.cycle[0] - first.cycle[0];
  const double per_job = job_cycles(window, total, job);
  auto share = [&](long n) { return double(n) / double(std::max(total, 1L)); };
  std::printf("qr_weight: %s, lone QR job %ld to %ld cycles from channel read to STAT_QR\n", mode_text(m).c_str(),
              job.shortest, job.longest);
  for (int c = 0; c < contexts; c++)
    std::printf("qr_weight: ctx %d, weight %d: %ld jobs, %s of the jobs and of the QR cycles (about %.0f cycles)\n", c,
                weights[c], jobs[c], pct(share(jobs[c])).c_str(), double(jobs[c]) * per_job);
  std::printf("qr_weight: window of %ld cycles from cycle %ld (%ld after the traffic started): %ld jobs, %.1f cycles "
              "each (%.1f a job of the window); ctx 0 got %s of the jobs and of the QR cycles (at least 40%% of the "
              "jobs needed)\n",
              window, first.cycle[0], first.cycle[0] - start, total, per_job,
              double(window) / double(std::max(total, 1L)), pct(share(jobs[0])).c_str());

  expect_stat(h, total >= 8, "at least eight QR jobs in the window");
  for (int c = 1; c < contexts; c++)
    if (jobs[c] < 1) h.env.fail(ctx_name(c) + " completed no QR job in the window beside the weight-16 context");
  expect_engine_busy(h, window, total, job);
  if (share(jobs[0]) < 0.40)
    h.env.fail("the weight-16 context got " + pct(share(jobs[0])) +
               " of the QR jobs against three of weight 1, below 40%");
}

// ---------------------------------------------------------------------------
// Sixteen contexts of one-vector blocks, context 0 at weight 16 with a QR
// ceiling C and the others at weight 1. The weight owes context 0 16/31 of the
// QR cycles, so every C tried binds. In a 16,384-cycle window it may take at
// most C/256 of the cycles plus 2,048 and the job in progress.
//
// The lower bound: below its ceiling, context 0 is owed more than C/256 by its
// weight, so it should be served up to the ceiling. A window can still miss
// the job in progress at its end, because STAT_QR counts a job as it
// completes, and the job of another context that context 0 waits for before
// its turn, so we allow two jobs, as the specification allows a committed
// context in the QR account: at least C/256 of the window's cycles less two jobs.

void test_qr_ceiling(Harness &h) {
  h.start();
  const Mode m = qr_mode(h);
  h.memory.latency_min = 2;
  h.memory.latency_max = 30;
  setup_qr_context(h, 0, 16);
  const JobTime job = lone_job_time(h, 0);
  for (int c = 1; c < h.num_ctx; c++) setup_qr_context(h, c, 1);
  std::printf("qr_ceiling: %s, lone QR job %ld to %ld cycles from channel read to STAT_QR\n", mode_text(m).c_str(),
              job.shortest, job.longest);

  const uint32_t rate_addr = reg::ctx(0, reg::kRate);
  auto feeding = keep_feeding(h, h.num_ctx);
  std::vector<std::string> missed;
  for (int ceiling : {24, 48, 76, 87}) {
    h.regs.write(rate_addr, rate_word(0, ceiling));
    h.expect_reg(rate_addr, rate_word(0, ceiling), "ctx=0 RATE");
    h.env.run(8192);
    const QrCounts first = read_qr(h, h.num_ctx);
    h.env.run(first.cycle[0] + kShareWindow - h.env.cycle());
    const QrCounts last = read_qr(h, h.num_ctx);

    long total = 0;
    for (int c = 0; c < h.num_ctx; c++) total += long(uint32_t(last.jobs[c] - first.jobs[c]));
    const long jobs = long(uint32_t(last.jobs[0] - first.jobs[0]));
    const long window = last.cycle[0] - first.cycle[0];
    const double per_job = job_cycles(window, total, job);
    const double limit = ceiling / 256.0;
    const double cycles = double(jobs) * per_job;
    const double upper = limit * double(window) + 2048.0 + per_job;
    const double lower = limit * double(window) - 2.0 * per_job;
    char line[320];
    std::snprintf(line, sizeof line,
                  "C %d (%s): ctx 0 completed %ld of %ld jobs in %ld cycles, %.1f cycles each, so about %.0f QR "
                  "cycles (%s), allowed %.0f to %.0f",
                  ceiling, pct(limit).c_str(), jobs, total, window, per_job, cycles,
                  pct(cycles / double(window)).c_str(), lower, upper);
    std::printf("qr_ceiling: %s\n", line);
    expect_stat(h, total >= 16, "at least sixteen QR jobs in the window");
    expect_engine_busy(h, window, total, job);
    if (cycles > upper || cycles < lower) missed.push_back(line);
  }

  // The ceiling comes off so that context 0 drains at its weight
  h.regs.write(rate_addr, 0);
  *feeding = false;
  std::vector<int> ctxs;
  for (int c = 0; c < h.num_ctx; c++) ctxs.push_back(c);
  h.finish_clean(ctxs);

  if (!missed.empty())
    h.env.fail(std::to_string(missed.size()) + " ceilings gave a QR share outside the allowed range, first " +
               missed.front());
}

// ---------------------------------------------------------------------------
// Slots of a weight-16 context beside three of weight 1, all with 128-vector
// blocks of a small mode. Context 0 may send only a set number of vectors
// ahead of its issue. At 17, a group and the vector that releases it, its
// next group completes a few cycles after its last group ends, so it has a
// short gap after every group. The specification bounds no window of a
// weighted share, so this prints the shares and checks only its stimulus.

void test_slot_gap(Harness &h) {
  h.start();
  h.memory.latency_min = 10;
  h.memory.latency_max = 40;
  const Mode m = make_mode(4, 2, 0, 4);
  const std::vector<int> weights = {16, 1, 1, 1};
  const int contexts = int(weights.size());
  std::vector<int> ctxs;
  for (int c = 0; c < contexts; c++) {
    CtxSetup s = setup_of(m);
    s.weight = weights[c];
    s.ring_log2 = 5;
    s.axi_limit = 4;
    h.dec.window[c] = 4096;
    h.setup(c, s);
    ctxs.push_back(c);
  }

  // Vector issues by context, from the latency monitor
  std::vector<std::vector<long>> issues(contexts);
  latency_log().on_issue = [&](int c, bool) {
    if (c < contexts) issues[c].push_back(h.env.cycle());
  };
  auto count = [&](int c, long from, long to) {
    const auto &v = issues[c];
    return long(std::lower_bound(v.begin(), v.end(), to) - std::lower_bound(v.begin(), v.end(), from));
  };

  long ahead = LONG_MAX;
  bool feeding = true;
  h.env.every_cycle([&] {
    if (feeding)
      for (int c : ctxs)
        while (h.sb.pending(c) < 3) h.send(c, 128, random_channel(h, 5, 20));
    const long started = h.sent_counts[0].vectors - long(h.chan.queued(0));
    h.chan.hold[0] = ahead != LONG_MAX && started >= long(issues[0].size()) + ahead;
  });

  for (long limit : {LONG_MAX, 24L, 20L, 18L, 17L}) {
    ahead = limit;
    h.env.run(8192);
    const long from = h.env.cycle();
    h.env.run(kShareWindow);
    const long to = h.env.cycle();
    long used = 0;
    std::string shares;
    for (int c : ctxs) {
      used += count(c, from, to);
      shares += (shares.empty() ? "ctx " : ", ctx ") + std::to_string(c) + " " +
                pct(double(count(c, from, to)) / double(kShareSlots));
    }
    const std::string text = limit == LONG_MAX ? "any number of" : "at most " + std::to_string(limit);
    std::printf("slot_gap: ctx 0 at weight 16 against three of weight 1, %s vectors sent ahead of its issue, "
                "slots: %s\n",
                text.c_str(), shares.c_str());
    expect_stat(h, used >= kShareSlots - 64, "every slot of the window used");
  }

  ahead = LONG_MAX;
  feeding = false;
  h.finish_clean(ctxs);
  latency_log().on_issue = nullptr;
}

TestRegistration r_qr_weight("qr_weight", test_qr_weight);
TestRegistration r_qr_ceiling("qr_ceiling", test_qr_ceiling);
TestRegistration r_slot_gap("slot_gap", test_slot_gap);

}  // namespace

}  // namespace tb
