volatile int sink;
static unsigned char first[64];
static unsigned char second[64];
static unsigned char both[64];

// The third branch is taken exactly when the first two were, and the
// fourth when exactly one was. The compiler cannot see that, so each is a
// real branch whose direction follows from the global history.
__attribute__((noinline)) static void step(int a, int b, int c, int d)
{
  if (a)
    sink = 3;
  if (b)
    sink = 5;
  if (c)
    sink = 7;
  if (d)
    sink = 11;
}

int main(void)
{
  unsigned seed = 777;

  // Eight random pairs, repeated, so the first two branches follow a short
  // pattern that the history also holds.
  for (int i = 0; i < 64; i++) {
    if (i < 8)
      seed = seed * 1664525u + 1013904223u;
    first[i] = i < 8 ? (seed >> 20) & 1 : first[i - 8];
    second[i] = i < 8 ? (seed >> 21) & 1 : second[i - 8];
    both[i] = first[i] & second[i];
  }
  for (int round = 0; round < 40; round++) {
    for (int i = 0; i < 64; i++)
      step(first[i], second[i], both[i], first[i] ^ second[i]);
  }
  return 0;
}
