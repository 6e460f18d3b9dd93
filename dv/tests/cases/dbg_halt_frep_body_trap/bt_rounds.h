/* bt_rounds.h: the rounds of dbg_halt_frep_body_trap, shared by kernel.S and host.c: their
 * number, each round's frep count (rs1, repetitions minus 1) and fourth body instruction
 * (1: fld f4, 64(s0), illegal in a body; 0: fadd f4, f4, f2). */
#ifndef BT_ROUNDS_H
#define BT_ROUNDS_H

#define BT_ROUNDS 3
#define BT_RS1_0 11
#define BT_LOAD_0 0
#define BT_RS1_1 3
#define BT_LOAD_1 1
#define BT_RS1_2 20
#define BT_LOAD_2 1

#endif
