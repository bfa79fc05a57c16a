volatile int sink;
static unsigned char path[512];

__attribute__((noinline)) static int walk(int n);

// A site function is a frame of its own, so it takes two levels off n and
// the call depth stays at most n.
__attribute__((noinline)) static int site_a(int n)
{
  int r = walk(n - 2);
  __asm__ volatile("" ::: "memory");
  return r + 1;
}

__attribute__((noinline)) static int site_b(int n)
{
  int r = walk(n - 2);
  __asm__ volatile("" ::: "memory");
  return r ^ n;
}

__attribute__((noinline)) static int site_c(int n)
{
  int r = walk(n - 2);
  __asm__ volatile("" ::: "memory");
  return r - 3;
}

// Five call sites in walk and one in each site function, picked by the
// data, so the return addresses do not repeat in a short pattern.
__attribute__((noinline)) static int walk(int n)
{
  int r;
  if (n <= 0)
    return 0;
  switch (path[n]) {
  case 0:
    r = site_a(n);
    break;
  case 1:
    r = site_b(n);
    break;
  case 2:
    r = site_c(n);
    break;
  case 3:
    r = walk(n - 1) + 5;
    break;
  default:
    r = walk(n - 1) * 3;
    break;
  }
  __asm__ volatile("" ::: "memory");
  return r;
}

int main(void)
{
  unsigned seed = 12345;
  int total = 0;

  for (int round = 0; round < 4; round++) {
    for (int i = 0; i < 512; i++) {
      seed = seed * 1103515245u + 12345u;
      path[i] = (seed >> 16) % 5;
    }
    total += walk(400);
    sink = total;
  }
  return 0;
}
