/* qch_ndmreset_open: kernel of the Q-channel test of an ndmreset while a hart's load from
 * the SoC (narrow master) is open and the power controller waits in REQUEST.
 *
 * The image holds both programs; the host selects one through prog_sel after each load
 * (initialized data: hart 0 clears .bss at its start). Program 1: hart 0 loads the word at
 * 0x3000_0000 (lw t0, 0(s0) with s0 = 0x3000_0000) and would store it to loaded_word[1];
 * the ndmreset cuts it while the SoC owes the answer, so loaded_word[1] keeps its initial
 * word. Program 2 (after the release): hart 0 loads the word at 0x3000_0040 and stores it
 * to loaded_word[0]. Other harts return at once. ext_words is the SoC memory's contents
 * (.ext.data at 0x3000_0000): 0x44332211 at 0x3000_0000 and 0xa3a2a1a0 at 0x3000_0040.
 * loaded_word is initialized data, so the host's 64-bit image load writes its TCDM word
 * whole before the 32-bit stores. */
#include <stdint.h>

#define EXT_WORDS 17

__attribute__((section(".ext.data"))) volatile uint32_t ext_words[EXT_WORDS] = {
    [0] = 0x44332211u, [16] = 0xa3a2a1a0u};
volatile uint32_t prog_sel = 1;
volatile uint32_t loaded_word[2] __attribute__((aligned(8))) = {0x5a5a5a5au, 0x5a5a5a5au};

int main(uint32_t hart)
{
    if (hart != 0) {
        return 0;
    }
    if (prog_sel == 1) {
        __asm__ volatile("li s0, 0x30000000\n\tlw t0, 0(s0)\n\tsw t0, 0(%0)\n"
                         :
                         : "r"(&loaded_word[1])
                         : "s0", "t0", "memory");
    } else {
        __asm__ volatile("li s0, 0x30000000\n\tlw t0, 64(s0)\n\tsw t0, 0(%0)\n"
                         :
                         : "r"(&loaded_word[0])
                         : "s0", "t0", "memory");
    }
    return 0;
}
