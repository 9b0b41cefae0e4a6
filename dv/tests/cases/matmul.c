/* Integer matrix multiply, checked against row and column sums */
#define SIZE 12

static long a[SIZE][SIZE];
static long b[SIZE][SIZE];
static long c[SIZE][SIZE];

int main(void)
{
    unsigned long seed = 0x9e3779b97f4a7c15ul;

    for (long i = 0; i < SIZE; i++) {
        for (long j = 0; j < SIZE; j++) {
            seed ^= seed << 13;
            seed ^= seed >> 7;
            seed ^= seed << 17;
            a[i][j] = (long)(seed & 0xffff) - 0x8000;
            b[i][j] = (long)((seed >> 24) & 0xfff) - 0x800;
        }
    }

    for (long i = 0; i < SIZE; i++) {
        for (long j = 0; j < SIZE; j++) {
            long sum = 0;
            for (long k = 0; k < SIZE; k++)
                sum += a[i][k] * b[k][j];
            c[i][j] = sum;
        }
    }

    /* sum(C) must equal sum over k of colsum(A)[k] * rowsum(B)[k] */
    long total = 0;
    long check = 0;
    for (long i = 0; i < SIZE; i++)
        for (long j = 0; j < SIZE; j++)
            total += c[i][j];
    for (long k = 0; k < SIZE; k++) {
        long column = 0;
        long row = 0;
        for (long i = 0; i < SIZE; i++) {
            column += a[i][k];
            row += b[k][i];
        }
        check += column * row;
    }
    return total != check;
}
