#!/usr/bin/env python3

import argparse
import random

# REGISTERS
# x1 link, x2 stack, x3 expected mcause, x4 resume address, x5 second link,
# x8 data base, x9 loop count. Random results go to the pool only.
POOL = [6, 7] + list(range(10, 32))
COMPACT = list(range(10, 16))
SOURCES = POOL + [0, 1, 2, 3, 4, 8, 9]

CORNERS = [0, 1, 2, -1, -2, 0x80000000, 0x7FFFFFFF, 0x80000001, 0x10000, 0xFFFF, 3, 0x55555555]
DATA_WORDS = 64
LEAVES = 6
CHAIN_DEPTH = 6

ALU = ["add", "sub", "sll", "slt", "sltu", "xor", "srl", "sra", "or", "and"]
ALU_IMM = ["addi", "slti", "sltiu", "xori", "ori", "andi"]
SHIFT_IMM = ["slli", "srli", "srai"]
MULDIV = ["mul", "mulh", "mulhsu", "mulhu", "div", "divu", "rem", "remu"]
BRANCHES = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]
LOADS = {"lb": 1, "lbu": 1, "lh": 2, "lhu": 2, "lw": 4}
STORES = {"sb": 1, "sh": 2, "sw": 4}

# mscratch, mepc, mcause, mtval, mie, mxie, mcounteren, mbuserr, pmpaddr0 to 3,
# the counters and the CSRs whose writes are ignored. misa is only read,
# because Spike lets a write turn extensions off.
WRITABLE_CSRS = [0x340, 0x341, 0x342, 0x343, 0x304, 0x7C0, 0x306, 0x7C1, 0x3B0, 0x3B1, 0x3B2, 0x3B3,
                 0xB00, 0xB80, 0xB02, 0xB82, 0x310, 0xB03, 0xB83, 0x323]
MASKED_CSRS = [0xB00, 0xB80]
# marchid is left out because Spike reads 5 there, and hpmcounter3 because
# Spike has no Zihpm and traps it.
READ_CSRS = [0x301, 0x310, 0x344, 0xB00, 0xB80, 0xB02, 0xB82, 0xB03, 0xB83, 0x323,
             0xF11, 0xF13, 0xF14, 0xF15, 0xFC0, 0xFC1, 0x3A0, 0x305, 0x300]

# Illegal words and reserved compressed parcels, each trapped with cause 2
ILLEGAL_WORDS = [0xFFFFFFFF, 0x02051513, 0x40001033, 0x0000B00F, 0x0000200F, 0x10600073, 0x00003003,
                 0x0000700B, 0x00006023, 0x00002067]
RESERVED_PARCELS = [0x0000, 0x0010, 0x6501, 0x6101, 0x4002, 0x8002, 0x1502, 0x9405]

MSTATUS_MPIE = 1 << 7
MSTATUS_MPP = 3 << 11


def hex32(value):
    return f"0x{value & 0xFFFFFFFF:08x}"


class Generator:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.lines = []
        self.label_count = 0
        self.compress = True
        self.recent = []
        self.in_function = False

    def label(self):
        self.label_count += 1
        return f".Lr{self.label_count}"

    def emit(self, *lines):
        self.lines.extend(f"    {line}" if not line.endswith(":") else line for line in lines)

    def rvc(self, allowed):
        if allowed != self.compress:
            self.compress = allowed
            self.emit(".option rvc" if allowed else ".option norvc")

    def destination(self, compact=False):
        register = self.rng.choice(COMPACT if compact else POOL)
        self.recent = ([register] + self.recent)[:4]
        return register

    def source(self):
        # Favour the last results so that forwarding paths are used
        if self.recent and self.rng.random() < 0.5:
            return self.rng.choice(self.recent)
        return self.rng.choice(SOURCES)

    def value(self):
        if self.rng.random() < 0.5:
            return self.rng.choice(CORNERS) ^ (self.rng.choice([0, 1 << self.rng.randrange(32)]))
        return self.rng.getrandbits(32)

    # ARITHMETIC
    def alu(self):
        rng = self.rng
        kind = rng.randrange(6)
        rd = self.destination() if rng.random() < 0.95 else 0
        if kind == 0:
            self.emit(f"{rng.choice(ALU)} x{rd}, x{self.source()}, x{self.source()}")
        elif kind == 1:
            self.emit(f"{rng.choice(ALU_IMM)} x{rd}, x{self.source()}, {rng.randint(-2048, 2047)}")
        elif kind == 2:
            self.emit(f"{rng.choice(SHIFT_IMM)} x{rd}, x{self.source()}, {rng.randrange(32)}")
        elif kind == 3:
            self.emit(f"lui x{rd}, {rng.randrange(1 << 20)}")
        elif kind == 4:
            self.emit(f"auipc x{rd}, {rng.randrange(1 << 20)}")
        else:
            self.emit(f"li x{rd}, {hex32(self.value())}")

    def compressed(self):
        rng = self.rng
        self.rvc(True)
        kind = rng.randrange(7)
        if kind == 0:
            self.emit(f"c.li x{self.destination()}, {rng.randint(-32, 31)}")
        elif kind == 1:
            self.emit(f"c.lui x{self.destination()}, {rng.choice([rng.randint(1, 31), rng.randint(0xFFFE0, 0xFFFFF)])}")
        elif kind == 2:
            rd = self.destination()
            self.emit(f"c.addi x{rd}, {rng.choice([rng.randint(-32, -1), rng.randint(1, 31)])}")
        elif kind == 3:
            rd = self.destination()
            self.emit(f"c.{rng.choice(['mv', 'add'])} x{rd}, x{rng.choice(POOL + [1, 2, 8, 9])}")
        elif kind == 4:
            rd = self.destination(compact=True)
            self.emit(f"c.{rng.choice(['sub', 'xor', 'or', 'and'])} x{rd}, x{rng.choice(COMPACT + [8, 9])}")
        elif kind == 5:
            rd = self.destination(compact=True)
            operation = rng.choice(["srli", "srai", "andi", "slli"])
            if operation == "andi":
                self.emit(f"c.andi x{rd}, {rng.randint(-32, 31)}")
            else:
                self.emit(f"c.{operation} x{rd}, {rng.randint(1, 31)}")
        else:
            self.emit("c.nop")

    def muldiv(self):
        rng = self.rng
        first, second = self.destination(), self.destination()
        if rng.random() < 0.7:
            self.emit(f"li x{first}, {hex32(rng.choice(CORNERS))}",
                      f"li x{second}, {hex32(rng.choice(CORNERS + [1 << rng.randrange(32)]))}")
        for _ in range(rng.randint(1, 3)):
            rd = self.destination()
            self.emit(f"{rng.choice(MULDIV)} x{rd}, x{rng.choice([first, second, rd])}, x{rng.choice([first, second])}")

    # MEMORY
    def offset(self, size):
        return self.rng.randrange(0, 4 * DATA_WORDS, size)

    def memory(self):
        rng = self.rng
        # Functions leave the stack alone, because sp is their own frame there
        kind = rng.randrange(4 if self.in_function else 5)
        if kind == 0:
            name, size = rng.choice(list(LOADS.items()))
            self.emit(f"{name} x{self.destination()}, {self.offset(size)}(x8)")
        elif kind == 1:
            name, size = rng.choice(list(STORES.items()))
            self.emit(f"{name} x{self.source()}, {self.offset(size)}(x8)")
        elif kind == 2:
            # store then loads of the same or overlapping bytes, no gap
            store, size = rng.choice(list(STORES.items()))
            address = self.offset(4)
            self.emit(f"{store} x{self.source()}, {address + rng.randrange(0, 4, size)}(x8)")
            if rng.random() < 0.3:
                store, size = rng.choice(list(STORES.items()))
                self.emit(f"{store} x{self.source()}, {address + rng.randrange(0, 4, size)}(x8)")
            for _ in range(rng.randint(1, 2)):
                load, size = rng.choice(list(LOADS.items()))
                rd = self.destination()
                self.emit(f"{load} x{rd}, {address + rng.randrange(0, 4, size)}(x8)")
                if rng.random() < 0.5:
                    self.emit(f"add x{self.destination()}, x{rd}, x{self.source()}")
        elif kind == 3:
            self.rvc(True)
            if rng.random() < 0.5:
                self.emit(f"c.sw x{rng.choice(COMPACT)}, {rng.randrange(0, 128, 4)}(x8)")
            else:
                self.emit(f"c.lw x{self.destination(compact=True)}, {rng.randrange(0, 128, 4)}(x8)")
        else:
            self.rvc(True)
            slot = rng.randrange(0, 64, 4)
            self.emit(f"c.swsp x{self.source()}, {slot}(sp)", f"c.lwsp x{self.destination()}, {slot}(sp)")

    # CONTROL TRANSFERS
    def branch(self, depth):
        rng = self.rng
        skip = self.label()
        self.emit(f"{rng.choice(BRANCHES)} x{self.source()}, x{self.source()}, {skip}")
        for _ in range(rng.randint(1, 3)):
            self.item(depth + 1, simple=True)
        self.emit(f"{skip}:")

    def jump(self):
        rng = self.rng
        target = self.label()
        if rng.random() < 0.5:
            self.emit(f"j {target}")
        else:
            self.rvc(rng.random() < 0.5)
            register = self.destination()
            self.emit(f"la x{register}, {target}", f"jr x{register}")
        for _ in range(rng.randint(0, 2)):
            self.emit(f".word {hex32(rng.choice(ILLEGAL_WORDS))}")
        self.emit(f"{target}:")

    def call(self):
        rng = self.rng
        self.rvc(rng.random() < 0.6)
        kind = rng.randrange(5)
        leaf = f"leaf{rng.randrange(LEAVES)}"
        if kind == 0:
            self.emit(f"jal x1, {leaf}")
        elif kind == 1:
            self.emit(f"call {leaf}")
        elif kind == 2:
            register = self.destination()
            bias = rng.choice([0, 4, 8])
            self.emit(f"la x{register}, {leaf}-{bias}", f"jalr x1, {bias}(x{register})")
        elif kind == 3:
            self.emit(f"jal x5, link{rng.randrange(2)}")
        else:
            self.emit(f"call chain{rng.randrange(CHAIN_DEPTH)}")

    def loop(self):
        rng = self.rng
        top = self.label()
        self.emit(f"li x9, {rng.randint(2, 5)}", f"{top}:")
        for _ in range(rng.randint(3, 10)):
            self.item(depth=1)
        self.rvc(rng.random() < 0.5)
        self.emit("addi x9, x9, -1", f"bnez x9, {top}")

    def mret_jump(self):
        target, register = self.label(), self.destination()
        self.emit(f"la x{register}, {target}", f"csrw mepc, x{register}",
                  f"li x{register}, {MSTATUS_MPP}", f"csrs mstatus, x{register}",
                  f"li x{register}, {MSTATUS_MPIE}", f"csrc mstatus, x{register}", "mret", f"{target}:")

    def fence(self):
        self.emit(self.rng.choice(["fence", "fence rw, rw", "fence w, r", "fence.i"]))

    # CSRS
    def csr(self):
        rng = self.rng
        kind = rng.randrange(6)
        # Spike counts its own cycles, so a cycle count is masked in the
        # comparison and must not reach another register.
        if kind == 0:
            csr, operation = rng.choice(WRITABLE_CSRS), rng.choice(["csrrw", "csrrs", "csrrc"])
            rd = self.destination() if rng.random() < 0.8 and csr not in MASKED_CSRS else 0
            self.emit(f"{operation} x{rd}, {hex(csr)}, x{self.source()}")
        elif kind == 1:
            csr, operation = rng.choice(WRITABLE_CSRS), rng.choice(["csrrwi", "csrrsi", "csrrci"])
            rd = 0 if csr in MASKED_CSRS else self.destination()
            self.emit(f"{operation} x{rd}, {hex(csr)}, {rng.randrange(32)}")
        elif kind == 2:
            csr, rd = rng.choice(READ_CSRS), self.destination()
            self.emit(f"{rng.choice(['csrrs', 'csrrc'])} x{rd}, {hex(csr)}, x0")
            if csr in MASKED_CSRS:
                self.emit(f"xor x{rd}, x{rd}, x{rd}")
        elif kind == 3:
            # MIE and MPRV are never set, so the timer cannot interrupt and data accesses stay in M mode
            register = self.destination()
            self.emit(f"li x{register}, {rng.choice([0, MSTATUS_MPIE, MSTATUS_MPP, MSTATUS_MPP | MSTATUS_MPIE])}",
                      f"{rng.choice(['csrw', 'csrs', 'csrc'])} mstatus, x{register}")
        elif kind == 4:
            register = self.destination()
            self.emit(f"la x{register}, gs_trap_entry")
            if rng.random() < 0.5:
                self.emit(f"ori x{register}, x{register}, {rng.randrange(1, 4)}")
            self.emit(f"csrw mtvec, x{register}")
        else:
            rd, source = self.destination(), self.source()
            # PMP regions stay unlocked, so M mode is never denied
            self.emit(f"li x{rd}, {hex32(rng.getrandbits(32) & 0x1F1F1F1F)}",
                      f"csrrw x{rd}, pmpcfg{rng.randrange(2)}, x{rd}",
                      f"csrrw x0, pmpaddr{rng.randrange(8)}, x{source}")

    # TRAPS
    def trap(self):
        rng = self.rng
        resume = self.label()
        kind = rng.randrange(7)
        body, cause = [], 2
        if kind == 0:
            cause, body = rng.choice([(11, ["ecall"]), (3, ["ebreak"]), (3, [".option rvc", "c.ebreak"])])
        elif kind == 1:
            body = [f".word {hex32(rng.choice(ILLEGAL_WORDS))}"]
        elif kind == 2:
            body = [f".half {rng.choice(RESERVED_PARCELS):#06x}"]
        elif kind == 3:
            body = [rng.choice([f"csrr x{self.destination()}, 0x7ff", f"csrw mhartid, x{self.source()}",
                                f"csrrs x{self.destination()}, 0xfc0, x{rng.choice(POOL)}",
                                f"csrw mvendorid, x{self.source()}", f"csrw 0xc00, x{self.source()}"])]
        elif kind == 4:
            name, size = rng.choice([item for item in LOADS.items() if item[1] > 1])
            cause, body = 4, [f"{name} x{self.destination()}, {self.offset(size) + rng.randrange(1, size)}(x8)"]
        elif kind == 5:
            name, size = rng.choice([item for item in STORES.items() if item[1] > 1])
            cause, body = 6, [f"{name} x{self.source()}, {self.offset(size) + rng.randrange(1, size)}(x8)"]
        else:
            register = rng.choice(COMPACT)
            address, store = rng.choice([0x10000000 + 4 * rng.randrange(64), 0x100, 0x20010000]), rng.random() < 0.5
            cause = 7 if store else 5
            memory = f"c.sw x{rng.choice(COMPACT)}, 0(x{register})" if store else f"c.lw x{register}, 4(x{register})"
            body = [f"li x{register}, {hex32(address - (0 if store else 4))}", ".option rvc", memory]
        self.emit(f"la x4, {resume}", f"li x3, {cause}")
        self.emit(*body)
        self.compress = self.compress or ".option rvc" in body
        self.emit(f"{resume}:", "bnez x4, missed_trap")

    def fetch_fault(self):
        resume, register = self.label(), self.destination()
        target = self.rng.choice([0x20000000 + 4 * self.rng.randrange(256), 0x10010000])
        self.emit(f"la x4, {resume}", "li x3, 1", f"li x{register}, {hex32(target)}", f"jr x{register}",
                  f"{resume}:", "bnez x4, missed_trap")

    # MIX
    def item(self, depth=0, simple=False):
        rng = self.rng
        if rng.random() < 0.25:
            self.rvc(not self.compress)
        choices = [(self.alu, 30), (self.compressed, 12), (self.muldiv, 6), (self.memory, 14)]
        if not simple:
            choices += [(lambda: self.branch(depth), 8), (self.jump, 3), (self.csr, 7),
                        (self.trap, 5), (self.fetch_fault, 1), (self.fence, 1), (self.mret_jump, 1)]
            if not self.in_function:
                choices.append((self.call, 5))
            if depth == 0:
                choices.append((self.loop, 3))
        functions, weights = zip(*choices)
        rng.choices(functions, weights)[0]()

    def function(self, name, link, calls=None):
        self.in_function = True
        self.emit(".balign 2" if self.rng.random() < 0.5 else ".balign 4", f"{name}:")
        if calls:
            self.emit("addi sp, sp, -16", "sw x1, 12(sp)")
        for _ in range(self.rng.randint(2, 6)):
            self.item(depth=2, simple=self.rng.random() < 0.7)
        if calls:
            self.emit(f"call {calls}", "lw x1, 12(sp)", "addi sp, sp, 16")
        self.rvc(self.rng.random() < 0.5)
        self.emit(f"jr x{link}")
        self.in_function = False

    def program(self, items):
        self.lines += ['#include "gs_test.h"', "", "    .option arch, +zifencei", "    .text", "    .global main", "main:"]
        self.emit("addi sp, sp, -128", "sw x1, 124(sp)", "la x8, random_data", "li x3, 0", "li x4, 0", "li x9, 0")
        for register in POOL:
            self.emit(f"li x{register}, {hex32(self.value())}")

        # Spike resets region 0 to a NAPOT region over all memory, the
        # design resets every PMP register to zero, so both start from zero.
        self.emit("csrw pmpcfg0, x0", "csrw pmpcfg1, x0", *(f"csrw pmpaddr{index}, x0" for index in range(8)))
        for _ in range(items):
            self.item()
        self.rvc(True)

        self.lines += ["", "    # SIGNATURE"]
        self.emit("la x5, signature")
        for index, register in enumerate(POOL + [9]):
            self.emit(f"sw x{register}, {4 * index}(x5)")
        self.emit("li x6, 0", "mv x7, x8", "addi x10, x8, 256", "la x11, trap_sum", "addi x12, x5, 100")
        walk = self.label()
        self.emit("li x13, 0", f"{walk}:", "lw x14, 0(x7)", "xor x13, x13, x14", "slli x14, x13, 7",
                  "srli x13, x13, 25", "or x13, x13, x14", "addi x7, x7, 4", f"bltu x7, x10, {walk}")
        self.emit("lw x14, 0(x11)", "add x13, x13, x14", "lw x14, 4(x11)", "add x13, x13, x14",
                  "lw x14, 0(x5)", "add x13, x13, x14", "sw x13, 0(x12)")
        self.emit("lw x1, 124(sp)", "addi sp, sp, 128", "li a0, 0", "ret")

        self.lines += ["", "missed_trap:"]
        self.emit("li a0, 0x500", "j gs_fail")

        self.lines += ["", "    # FUNCTIONS"]
        for index in range(LEAVES):
            self.function(f"leaf{index}", 1)
        for index in range(2):
            self.function(f"link{index}", 5)
        for index in range(CHAIN_DEPTH):
            self.function(f"chain{index}", 1, f"chain{index + 1}" if index + 1 < CHAIN_DEPTH else None)
        self.rvc(True)

        self.lines += ["", "    # TRAP HANDLER"]
        self.lines += TRAP_HANDLER.splitlines()

        self.lines += ["", "    .data", "    .balign 4", "random_data:"]
        for _ in range(DATA_WORDS):
            self.emit(f".word {hex32(self.rng.getrandbits(32))}")
        self.lines += ["signature:", "    .space 104", "trap_sum:", "    .word 0, 0"]
        return "\n".join(self.lines) + "\n"


# A trap must have been armed with its resume address in x4 and its cause in
# x3. Anything else fails the program with 0x600 plus the cause.
TRAP_HANDLER = """    .global gs_trap_entry
    .balign 4
gs_trap_entry:
    csrw    mscratch, x5
    csrr    x5, mtval
    csrr    x5, mepc
    csrr    x5, mcause
    bne     x5, x3, unexpected_trap
    beqz    x4, unexpected_trap
    csrr    x3, mepc
    csrr    x5, mtval
    xor     x3, x3, x5
    csrw    mepc, x4
    la      x4, trap_sum
    lw      x5, 0(x4)
    slli    x5, x5, 3
    add     x5, x5, x3
    sw      x5, 0(x4)
    lw      x5, 4(x4)
    addi    x5, x5, 1
    sw      x5, 4(x4)
    li      x3, 0
    li      x4, 0
    li      x5, 0x1800
    csrs    mstatus, x5
    csrr    x5, mscratch
    mret
unexpected_trap:
    csrr    a0, mcause
    andi    a0, a0, 0x3F
    ori     a0, a0, 0x600
    j       gs_fail"""


def main():
    parser = argparse.ArgumentParser(description="Write a random RV32IMC_Zicsr test program.")
    parser.add_argument("--seed", required=True, help="seed name, for example random-0")
    parser.add_argument("--items", type=int, default=220)
    parser.add_argument("--output", required=True)
    args = parser.parse_args()
    with open(args.output, "w") as file:
        file.write(Generator(args.seed).program(args.items))


if __name__ == "__main__":
    main()
