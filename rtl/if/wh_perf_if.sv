// wh_perf_if: performance events from every unit to the performance monitor.
//
// Each unit drives its own record every cycle (pulses, or small counts for events that
// can happen several times a cycle). The monitor registers them before counting, so the
// counters lag the events by one cycle.
interface wh_perf_if;
  import wh_core_pkg::*;

  perf_frontend_t frontend;
  perf_decode_t decode;
  perf_rename_t rename;
  perf_issue_t issue;
  perf_execute_t execute;
  perf_lsu_t lsu;
  perf_dcache_t dcache;
  perf_mmu_t mmu;
  perf_rob_t rob;

  modport frontend_src(output frontend);
  modport decode_src(output decode);
  modport rename_src(output rename);
  modport issue_src(output issue);
  modport execute_src(output execute);
  modport lsu_src(output lsu);
  modport dcache_src(output dcache);
  modport mmu_src(output mmu);
  modport rob_src(output rob);
  modport pmu(input frontend, decode, rename, issue, execute, lsu, dcache, mmu, rob);
endinterface
