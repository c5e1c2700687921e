#pragma once

#include "bench.h"

namespace harness {

void power_miss_bound(Bench& bench);
void power_long_streak(Bench& bench);
void power_fill_sleep(Bench& bench);
void power_watchdog(Bench& bench);
void power_wdog_redirect(Bench& bench);
void power_gating_stream(Bench& bench);
void power_registers(Bench& bench);
void power_uoc_bank_legacy(Bench& bench);
void power_uoc_bank_wake(Bench& bench);
void power_uoc_bank_duty(Bench& bench);
void power_uoc_bank_off(Bench& bench);
void power_uoc_bank_off_reads(Bench& bench);
void power_uoc_bank_off_on(Bench& bench);
void power_uoc_bank_off_carry(Bench& bench);
void counter_wrap(Bench& bench);

}  // namespace harness
