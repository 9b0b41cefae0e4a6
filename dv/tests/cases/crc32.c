/* CRC-32 (IEEE 802.3, reflected) by table and bit by bit */
#define LENGTH 64

static unsigned int table[256];
static unsigned char buffer[LENGTH];

static unsigned int crc_bitwise(const unsigned char *data, long length)
{
    unsigned int crc = 0xffffffffu;

    for (long i = 0; i < length; i++) {
        crc ^= data[i];
        for (int bit = 0; bit < 8; bit++)
            crc = (crc >> 1) ^ (0xedb88320u & -(crc & 1u));
    }
    return ~crc;
}

static unsigned int crc_table(const unsigned char *data, long length)
{
    unsigned int crc = 0xffffffffu;

    for (long i = 0; i < length; i++)
        crc = table[(crc ^ data[i]) & 0xff] ^ (crc >> 8);
    return ~crc;
}

int main(void)
{
    static const unsigned char check_string[9] = "123456789";
    unsigned int seed = 1;

    for (unsigned int n = 0; n < 256; n++) {
        unsigned int crc = n;
        for (int bit = 0; bit < 8; bit++)
            crc = (crc & 1u) ? (crc >> 1) ^ 0xedb88320u : crc >> 1;
        table[n] = crc;
    }

    for (long i = 0; i < LENGTH; i++) {
        seed = seed * 1664525u + 1013904223u;
        buffer[i] = (unsigned char)(seed >> 24);
    }

    if (crc_table(check_string, 9) != 0xcbf43926u)
        return 1;
    if (crc_table(buffer, LENGTH) != crc_bitwise(buffer, LENGTH))
        return 2;
    return 0;
}
