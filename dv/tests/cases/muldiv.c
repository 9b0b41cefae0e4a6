/* Greatest common divisors, modular powers and the division corner cases */
#define PAIRS 16

/* One instruction, kept out of the optimizer's reach */
#define RV_OP(op)                                                            \
    static long op##_op(long x, long y)                                      \
    {                                                                        \
        long r;                                                              \
        __asm__ volatile(#op " %0, %1, %2" : "=r"(r) : "r"(x), "r"(y));     \
        return r;                                                            \
    }

RV_OP(div)
RV_OP(divu)
RV_OP(rem)
RV_OP(remu)
RV_OP(divw)
RV_OP(divuw)
RV_OP(remw)
RV_OP(remuw)
RV_OP(mulh)
RV_OP(mulhsu)
RV_OP(mulhu)
RV_OP(mulw)

static unsigned long gcd(unsigned long x, unsigned long y)
{
    while (y != 0) {
        unsigned long t = x % y;
        x = y;
        y = t;
    }
    return x;
}

static unsigned long power_mod(unsigned long base, unsigned long exponent, unsigned long modulus)
{
    unsigned long result = 1;

    base %= modulus;
    while (exponent != 0) {
        if (exponent & 1)
            result = result * base % modulus;
        base = base * base % modulus;
        exponent >>= 1;
    }
    return result;
}

static int signed_gcd(int x, int y)
{
    while (y != 0) {
        int t = x % y;
        x = y;
        y = t;
    }
    return x < 0 ? -x : x;
}

int main(void)
{
    static const long operands[] = {
        0, 1, -1, 7, -7, 0x7fffffffl, -0x80000000l, 0xffffffffl,
        0x7fffffffffffffffl, (long)0x8000000000000000ul, 0x123456789abcdefl, -0x5a5a5a5a5a5l,
    };
    const long count = sizeof(operands) / sizeof(operands[0]);
    unsigned long seed = 88172645463325252ul;
    unsigned long mix = 0;

    /* Fermat test with prime modulus 2147483647 */
    for (long i = 0; i < PAIRS; i++) {
        seed ^= seed << 13;
        seed ^= seed >> 7;
        seed ^= seed << 17;
        unsigned long x = (seed & 0xfffffff) + 1;
        unsigned long y = ((seed >> 28) & 0xfffff) + 1;
        unsigned long g = gcd(x, y);
        if (x % g != 0 || y % g != 0 || gcd(x / g, y / g) != 1)
            return 1;
        if (power_mod(x, 2147483646ul, 2147483647ul) != 1)
            return 2;
        mix += g + (unsigned long)signed_gcd((int)(x - y), (int)(y * 3 - x));
    }

    /* every operand pair, including divide by zero and overflow */
    for (long i = 0; i < count; i++) {
        for (long j = 0; j < count; j++) {
            long x = operands[i];
            long y = operands[j];
            mix += (unsigned long)div_op(x, y) ^ (unsigned long)rem_op(x, y);
            mix += (unsigned long)divu_op(x, y) ^ (unsigned long)remu_op(x, y);
            mix += (unsigned long)divw_op(x, y) ^ (unsigned long)remw_op(x, y);
            mix += (unsigned long)divuw_op(x, y) ^ (unsigned long)remuw_op(x, y);
            mix += (unsigned long)mulh_op(x, y) ^ (unsigned long)mulhsu_op(x, y);
            mix += (unsigned long)mulhu_op(x, y) ^ (unsigned long)mulw_op(x, y);
        }
    }

    if (div_op(5, 0) != -1 || remu_op(5, 0) != 5 || div_op(operands[9], -1) != operands[9])
        return 3;
    if (rem_op(operands[9], -1) != 0 || divw_op(-0x80000000l, -1) != -0x80000000l)
        return 4;
    return mix == 0 ? 5 : 0;
}
