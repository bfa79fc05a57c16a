volatile int sink;

// Inner loops with fixed trip counts from 2 to 32: the exit branch is
// predictable from local or global history, but not from a counter.
__attribute__((noinline)) static int run(int trips)
{
  int total = 0;
  for (int i = 0; i < trips; i++) {
    total += i ^ trips;
    __asm__ volatile("" ::: "memory");
  }
  return total;
}

int main(void)
{
  static const unsigned char counts[8] = {3, 7, 12, 5, 32, 17, 2, 24};
  int total = 0;

  for (int round = 0; round < 40; round++) {
    for (int k = 0; k < 8; k++)
      total += run(counts[k]);
    sink = total;
  }
  return 0;
}
